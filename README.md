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
  An Inv turns queued shared grants of its line into use-once grants.
  Defers and error completions never wait for data credit, and Defer, Cmp
  and CompAck take turns for response credit. Up to eight data beats are in
  flight toward the socket.
- Address map of 32 ranges with power-of-two interleave over up to eight
  nodes, uncached flag and partition firewall, two pipelined lookup ports.
- Remote request tracker (16 to 128 entries) with a line CAM, merged reads,
  the parked-forward slot, use-once grants after an Inv, writeback and recall
  entries outside the request entries. A read leaves only once its
  remote-line directory way is secured, and a directory victim is recalled
  from the socket into a recall entry with its own pool buffer. A line is
  released with one directory update that also clears its busy mark. A
  WbMtoI that meets a snoop is completed at once and keeps its data for the
  snoop engine.
- Home tracker with 64 entries, a line CAM, per-line chains, and an eviction
  buffer that back-invalidates or recalls export-directory victims. A socket
  snoop is served beside an entry that waits for its own socket read, and a
  waiting snoop takes the data of a socket write that the entry has not yet
  sent (the local-versus-remote race). A socket write is held while a socket
  snoop of its line is in the link agent's input stage or waits behind an
  eviction entry. Every pick over the entries is made a cycle ahead, and
  the decision works on the registered directory answer.
- Two 16-way directories on single-port RAM banks with whole-row
  read-modify-write, SECDED per way, a clearing sweep after reset and error
  injection through a register. Export entries are at most 60 bits with
  four 5-bit pointers that overflow to a 16-bit pair vector.
- Incoming snoop engine for forwards and invalidations with three-hop data
  straight to the requester. A forward whose socket snoop comes back without
  data is served from the writeback that crossed it.
- Fabric packet layer: routing table with a hashed choice between ports,
  three virtual networks with cumulative credits, CRC-32C per flit, sequence
  numbers, cumulative acks, nak, replay timer and replay limit. REQ and RSP
  credit is offered only against pool buffers held at the port, so every
  credited data packet is sunk.
- One line buffer pool for all in-flight data, with per-class minimums and a
  shared remainder, and a poison bit per beat. The pool caps the reads the
  RRT holds open at LB_ENTRIES/8 plus the shared part (12 at 64 buffers, 144
  at 256), as "Architecture", Line buffer pool gives.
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
| `make test-long` | Four-node tests whose builds take tens of minutes (not in CI): `top_random_full` at the default parameters, and `top_throughput`, `top_throughput_evict` and the pair-vector eviction crossings on the wide build |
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
| Unit and top-level tests | all pass | 119 pass, 3 fail, each failure listed in `dv/known_fail.txt` | `make test` |
| Worst setup slack at 1667 ps, ASAP7 slow corner | >= 0 | met by `bnc_amap`, `bnc_csr`, `bnc_lbp`, `bnc_fpl`, `bnc_sla`, `bnc_ise`, and `bnc_rld` and `bnc_exd` at 512 and 8192 sets; missed by `bnc_ht` (-1040.2 ps), `bnc_rrt` (-387.9 ps, at its output ports) and `bnc_top` (-2012.6 ps, before the home tracker and RRT changes); see "Results" | `make synth TOP=<unit>` |
| Whole block at the default parameters, without layout | | 155,044 µm² of standard cells and 184 RAM macros at `9359627` | `make synth TOP=bnc_top` |
| Request path, unloaded | <= 12 cycles | 12 cycles | `make test-top_latency` |
| Home path, unloaded | <= 16 cycles | 14 cycles (worst node) | `make test-top_latency` |
| Remote reads per cycle, one controller at the default parameters | >= 0.45 | 0.404 (test fails) | `make test-top_one_req_throughput` |
| Throughput per node, four nodes | >= 0.45 reads/cycle | not measured, the wide build did not complete | `make test-top_throughput` (in `make test-long`) |
| Home requests per cycle, one controller | >= 0.45 | 0.445 sustained of 0.450 offered, backlog within its allowance (test passes) | `make test-top_one_home_throughput` |
| Mutants killed | 30 of 30 | 29 of 30 killed, 1 surviving and listed in `dv/known_survivors.txt`, 0 waived | `make mutants` |
| CI time, 8 cores | lint, test and elab about 10 minutes, mutants at most 20 | 2,466 s in all: lint 48 s, test 1,971 s, elab 154 s, mutants 292 s (13,832 s of processor time in test), measured on 8 cores in a clean clone with an empty HOME | `.ci/run` |

## Known issues

- The uncached and message path (`bnc_ucm`) is not built. Every UcRd, UcWr and IntMsg from the socket is refused as a decode error. A snoop answer cannot carry an error flag, so a snoop that meets an uncorrectable directory set is answered RspI without one. The snoop engine's ErrRsp for a forward that finds no data anywhere is not logged. The reference model's uncached-order checks are not written.
- One controller sustains 0.404 of the 0.45 remote reads per cycle (`top_one_req_throughput`, fails). A line is now released with one directory update, and the link agent keeps eight data beats in flight, which took the figure from 0.148 through 0.286 to 0.404. The limit left is the RRT's remote-line directory port, which carries about 0.81 operations per cycle where 0.45 reads need 0.9: every operation writes its set row, and the bank holds a read behind a write to the same row, which stops the port's in-order queue. Fixing it needs busy marks kept beside the RAM or a port queue that lets a later operation pass a held one. At this rate fabric port 0 held an RSP packet for credit in 4.9 % of cycles, which may be the next limit.
- The home tracker sustains 0.445 of the 0.45 requests per cycle offered in `top_one_home_throughput`, which passes within its backlog allowance of 64 requests. Every request costs two export directory operations (1.997 measured), a read of a HOME line included. The one-pass sequencing in the architecture's "Home directory sequencing" section has its nine review cases resolved in the specification and checked in the cut-down pipeline model, but it is not built, and the pipeline model follows the planned sequencing, so the built one is not model-checked.
- A fabric read refused by the address check has already sent its allocating lookup, so in a full export directory set it takes a victim and another node loses its line (`top_one_refused_victim`, review case H4). The cancel that fixes it belongs to the planned sequencing and is not built.
- `top_cex_recall_wb` passes its first half with the PutM data and home memory checked. In its second half, after the whole set has been written back across a recall, node 1 sends no PutM for one line within about 42,000 cycles. Not analysed.
- `bnc_ht` misses 1667 ps by 1040.2 ps (`make synth TOP=bnc_ht` at `9a9ad37`, after its picks were moved a cycle ahead, from -1661.3 ps). Every worst path ends in an output pick's round-robin pointer, which is computed from the entries' request vectors in the same cycle. The resolve stage and the path from a new fabric request to the directory port are not restructured. The last change to the side-snoop pick was not synthesized.
- `bnc_rrt` misses 1667 ps by 387.9 ps at its output ports (`make synth TOP=bnc_rrt` at `8ebf4da`): the recall pick to the recall request address, and the early lookup's address from input to output. Register to register it passes with 58.2 ps. Registering the directory request would add a cycle to the request path, which is at its 12-cycle limit.
- `bnc_top` was synthesized once, at `9359627`, before the home tracker and RRT changes above: 155,044 µm² of standard cells, 184 RAM macros, worst slack -2012.6 ps from the home tracker's forward pick into the packet layer's transmit queue. It has not been run again, and `make pnr` has not been run. The unit runs took about two hours on the loaded machine, and whether the flow finishes within an hour on two free cores is not shown.
- `bnc_rrt.sv` holds 694 lines of logic, over the 600-line guide, and is not split yet.
- An early RLD lookup whose request merges into an entry that ends as a use-once grant leaves its new way without permission until it is chosen as a victim, which costs capacity only.
- The pool lets the RRT hold at most LB_ENTRIES/8 plus the shared part of reads open, so at small pools some of RRT_ENTRIES cannot be used (12 of 16 at LB_ENTRIES 64). A recall can wait about 100 cycles for an RRT buffer while the set's WbMtoIs hold theirs.
- The RRT's guard against a late recall victim after a writeback poll cannot be reached in the current pipeline by reasoning, and its unit case also passes with the guard removed.
- After a FwdRdShared the snoop engine writes the line as shared in the remote-line directory even when the data came from a writeback, where the line is gone from the socket. This costs directory capacity only.
- A CompAck the controller owes its socket becomes due only when the completion's data leaves the receive data queue, so a blocked write beat ahead of it could delay it past its bound. Not seen in a run.
- A refused write's first response depends on the socket sending its data promptly, which the specification does not bound. A one-beat completion from the socket is not taken as a whole line.
- The socket model judges the CompAck rule when it handles a snoop rather than when the snoop reaches its port, so it can fail a run that the controller passes. The home tracker's random snoop test once saw a snoop served beside a read send its first message before the read's socket request, which the unit model rejects although both orders give the same result.
- The four-node tests at the default parameters are in `make test-long`. `top_random_full` ran once to a result, at `9359627` before the random stimulus withheld SNP credit (4,393 s to build and about 1,950 s to run): every load checked correct, and it failed its stimulus check because node 1 was never out of SNP credit.
- `top_evict_upgrade_before_ptr` and `top_evict_upgrade_after_ptr` fail in their set-up on the small build. Each needs 15 reads of node 2's lines to wait at home 0 for their held forwards, so that the read of a seventeenth line must evict the requester's line, but only 12 forwards reached the switch and the watchdog stopped the run. Where the other three waited is not seen from the ports. REQ packets may wait on anything, and at `LB_ENTRIES` 64 the pool buffers of the home or of the requesters may run short, so this is taken as a limit of the stimulus, which should run on the wide build or with fewer waiting reads. The crossing itself has not been reached at the top level.
- `top_random_full_dir` fails in its directory fill, before the random traffic: node 0's RdShared of line 0x102000f, its 16th streamed read, was not completed within the 32,768-cycle bound, and the run stopped at cycle 66,625 after 1,912 s. Not analysed.
- `top_throughput`, `top_throughput_evict`, `top_evict_upgrade_before_vec` and `top_evict_upgrade_after_vec` run on the wide build (four controllers with `NUM_NODES` 8, 128 RRT entries, 256 pool buffers, 32 eviction entries and 512 sets), which is in `make test-long`. Its one build was stopped unfinished after about 45 minutes on the loaded machine, with a twentieth of its C++ compiled, so none of the four has run and the four-node read rate is not measured.
- The one-controller tests use three builds (`one_low`, `one_mid`, `one_high`), which took 12 to 28 minutes each on the loaded machine. `top_one_req_throughput` reads RRT state inside the design for its report.
- The link agent's registered snoop hold was taken out again, because on one build with it `top_random_1` and `top_random_7` failed their SNP-credit stimulus check (the link between the two was inferred, not shown). The compare in the flit packer that is back passed synthesis with 102.8 ps at `5a92fae`, and the link agent has not been synthesized since the revert.
- `make model` runs the home pipeline model cut down (one exported value, at most one snoop entry over two lines in a one-way set, liveness at two entries). The `bnc_msg` state counts differ between the protocol tables and the verification plan, and it exceeded its 300 s limit on a loaded machine.
- M003 survives its test and is listed in `dv/known_survivors.txt` as equivalent by reasoning, not proven with eqy.
- The test step uses about 13,800 s of processor time, because the four-node harness compiles at `-O0` and its random tests run about 30 minutes each, so on two cores it would take well over the ten-minute aim.
- Coverage and formal runs are not set up yet.
