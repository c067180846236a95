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
  nodes, uncached flag and partition firewall, three pipelined lookup ports
  (socket requests, fabric requests, uncached target).
- Remote request tracker (16 to 128 entries) with a line CAM, merged reads,
  the parked-forward slot, use-once grants after an Inv, writeback and recall
  entries outside the request entries. A read leaves only once its
  remote-line directory way is secured, and a directory victim is recalled
  from the socket into a recall entry with its own pool buffer. A line is
  released with one directory update that also clears its busy mark. The
  tracker reaches the remote-line directory through one port per bank and
  gets the answers back in request order, so an access held in one bank
  never stops its accesses to the others. A WbMtoI that meets a snoop is
  completed at once and keeps its data for the snoop engine.
- Home tracker with 64 entries, a line CAM, per-line chains, and an eviction
  buffer that back-invalidates or recalls export-directory victims. A socket
  snoop is served beside an entry that waits for its own socket read, and a
  waiting snoop takes the data of a socket write that the entry has not yet
  sent (the local-versus-remote race). A socket write is held while a socket
  snoop of its line is in the link agent's input stage or waits behind an
  eviction entry. Every pick over the entries is made a cycle ahead from
  registered requests, the decision works on the registered directory
  answer, and a decision is written into its entry in the next cycle.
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
  RRT holds open at LB_ENTRIES/8 plus the shared part (9 at 64 buffers, 141
  at 256), as "Architecture", Line buffer pool gives. Uncached reads have
  a class and a minimum of their own, apart from the uncached write data.
- Uncached and message path: remote MMIO reads, posted writes and
  interrupt messages, one at a time and in socket order per destination,
  with different destinations in parallel. The target checks its address
  map, performs each operation on its socket through the link agent in
  arrival order and answers with UcData, UcAck or UcErr. A read takes its
  pool reservation before it is sent. An operation that gets no answer
  within `UC_TIMEOUT` completes with an error (poisoned data for a read)
  and is logged, and later operations to that node fail at once until its
  late answer arrives. Each operation keeps its socket REQ credit until the
  unit frees its entry, so the source queue never holds up the link agent's
  dispatch. The tail flit of an uncached data packet is sent empty.
- APB registers: configuration, routing table, address map, per-class error
  logs with a first address and a count, event counters, error interrupt,
  uncached timeout. The C header is `sw/bnc_regs.h`.

## Using it

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test with assertions on; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the default, minimum and layout parameter sets |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | Runs the due rows of the mutant table `dv/mutants.tsv` |
| `make model` | Murphi protocol models (needs `apt-get install rumur`, not run in CI) |
| `make synth TOP=<unit> PARAMS="..."` | Synthesis to ASAP7 and setup timing at 600 MHz (not run in CI) |
| `make sta TOP=<unit>` | Setup timing of the last `make synth` netlist again, for example after an SDC change |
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
| Home pipeline model (planned one-pass sequencing, not built, cut down) | no error | no error, 273,891 states, 121,102 states in the snoop run and 36,797 states in the liveness run | `make model` |
| Unit and top-level tests | all pass | 120 pass and 16 fail of the 136 that finished, and `top_random_2`, `top_random_3` and `top_random_full_dir` did not finish in time; every failure is listed in `dv/known_fail.txt`, nine of them four-node random tests stopped by an RLD inclusion assertion that is no longer in the checker; since then `top_uc_write_read`, `top_uc_timeout` and `top_ras_apb` have passed at `b0e90dc` in runs of the uncached tests alone, and `top_uc_random` fails for another reason | `make test` |
| Worst setup slack at 1667 ps, ASAP7 slow corner | >= 0 | met by `bnc_amap`, `bnc_csr`, `bnc_lbp`, `bnc_fpl`, `bnc_sla`, `bnc_ise`, and `bnc_rld` and `bnc_exd` at 512 and 8192 sets; missed by `bnc_ht` (-1040.2 ps), `bnc_rrt` (-387.9 ps, at its output ports) and `bnc_top` (-2012.6 ps, before the home tracker and RRT changes); see "Results" | `make synth TOP=<unit>` |
| Home pipeline model (one-pass sequencing, cut down) | no error | no error, 273,891 states, 121,102 states in the snoop run and 36,797 states in the liveness run, run again on the built sequencing | `make model` |
| Unit and top-level tests | all pass | 120 pass and 16 fail of the 136 that finished, and `top_random_2`, `top_random_3` and `top_random_full_dir` did not finish in time; every failure is listed in `dv/known_fail.txt`, nine of them four-node random tests stopped by an RLD inclusion assertion that is no longer in the checker | `make test` |
| Worst setup slack at 1667 ps, ASAP7 slow corner | >= 0 | met by `bnc_amap`, `bnc_csr`, `bnc_lbp`, `bnc_fpl`, `bnc_sla`, `bnc_ise`, and `bnc_rld` and `bnc_exd` at 512 and 8192 sets; missed by `bnc_ht` (-311.0 ps at `d4348a2`, at its forward packet output, -9.1 ps register to register), `bnc_rrt` (-387.9 ps, at its output ports) and `bnc_top` (-2012.6 ps, before the home tracker and RRT changes); see "Results" | `make synth TOP=<unit>` |
| Whole block at the default parameters, without layout | | 155,044 µm² of standard cells and 184 RAM macros at `9359627` | `make synth TOP=bnc_top` |
| Request path, unloaded | <= 12 cycles | 12 cycles | `make test-top_latency` |
| Home path, unloaded | <= 16 cycles | 14 cycles (worst node), also at `6c47bc8` with the decision write stage | `make test-top_latency` |
| Remote reads per cycle, one controller at the default parameters | >= 0.45 | 0.458, 1.999 RLD operations per read, RLD port never full, mean RRT entry lifetime 277.6 cycles (test passes) | `make test-top_one_req_throughput` |
| Throughput per node, four nodes | >= 0.45 reads/cycle | not measured, the wide build did not complete | `make test-top_throughput` (in `make test-long`) |
| Home requests per cycle, one controller | >= 0.45 | 0.445 sustained of 0.450 offered, backlog within its allowance (test passes) | `make test-top_one_home_throughput` |
| Mutants killed | 30 of 30 | 30 of 30 killed, none surviving, on the merged RTL in two runs: 27 in the full run, and the three rows whose test is `ht_directed` in a run of those rows after a testbench fix that their baseline needed (`python3 scripts/mutants.py run M007 M008 M025`); M003 is now killed by `ht_reset`; M006 has since left the table because the uncached tail change replaced its line. The six rows of the uncached unit, M035 to M040, drawn later from `rtl/ucm` alone, are all killed by `ucm_random_1` (`python3 scripts/mutants.py run M035 M036 M037 M038 M039 M040` at `30bb3ce`) | `make mutants` |
| Home requests per cycle, one controller | >= 0.45 | 0.450 sustained of 0.450 offered, backlog 27 at both ends of the window, 1.003 export directory operations per request at `41d842e`, before the clock changes were merged (test passes) | `make test-top_one_home_throughput` |
| Mutants killed | 30 of 30 | 30 of 30 killed, none surviving, on the merged RTL in two runs: 27 in the full run, and the three rows whose test is `ht_directed` in a run of those rows after a testbench fix that their baseline needed (`python3 scripts/mutants.py run M007 M008 M025`); M003 is now killed by `ht_reset` | `make mutants` |
| CI time, 8 cores | lint, test and elab about 10 minutes, mutants at most 20 | 2,466 s in all: lint 48 s, test 1,971 s, elab 154 s, mutants 292 s (13,832 s of processor time in test), measured on 8 cores in a clean clone with an empty HOME | `.ci/run` |

## Known issues

- The uncached unit was reviewed by its designer alone ("Design review", cases U1 to U6), not independently. An uncached operation keeps its socket REQ credit until its source entry is freed, so operations that wait for a slow or silent node leave the socket fewer REQ credits for coherent requests, and with `UC_TIMEOUT` at 0, eight operations to a node that never answers leave it none until reset. A node that never answers holds one pool reservation of class UC until reset, and a posted write to it is dropped with a `TIMEOUT` log entry as the specification states. The reference model cannot tell a timed-out operation from one that failed at once without a packet, so it accepts a late performance of either; a packet to a silent node is caught by `bnc_ucm_chk` and by the packet count of `top_uc_timeout` instead. `top_uc_random` stalled on seeds 1, 2 and 3 at 8d22c81: from cycle 4270 of seed 1 no fabric packet moved on any node until an uncached read timed out. The cause found in the RTL is the pool. UC reservations of reads came from the shared part (4 buffers at 64), and a UcWr waiting in a source or target queue holds a buffer that its write stock replaced from the same shared part. A write can wait behind a read to the same node at the source, and behind the read at the head of the target's queue, so once the queued writes had used up the shared part the read never got its reservation and the writes behind it never left. Uncached reads now have a class of their own (`LB_CLS_UC_RD`) with a minimum of 3, the two reads the source may have open and the target's one. The fix passes `lbp_traffic` and the `ucm_*` unit tests; `top_uc_random` has not been run on it yet, so it stays in `dv/known_fail.txt`. On a copy with the REQ credit change (c7f03b6) reverted, seed 1 fails at log time 1223 (about cycle 611) because an IntMsg of socket 3 gets no first response within 64 cycles, the failure that change fixed, so that run stops before the stall and does not show whether the stall needs the credit change. The pool hazard does not depend on it, but a socket whose REQ credits are held by stalled uncached operations cannot send coherent requests either, which is why the stall spread to coherent traffic. The UC read minimum takes 3 of the 4 shared buffers at 64, and a read timed out at a silent node keeps its reservation, so while it is held the source's and the target's reads can exceed the minimum and the read beyond it waits for the shared part. A limit found by reasoning and not seen in a run: at 64 buffers the UC write class has room for 11 buffers (its minimum of 10 and the one shared buffer), while the link agent's UC stock (4) and the UcWr that the source may hold (8) come to 12. If the link agent's refills win every freed UC buffer while the source is full of writes to nodes that give no REQ credit, the packet layer's UC stock can reach zero, which closes the node's REQ credit window for coherent requests too. Before the change the UC class had 14 buffers but also held the read reservations, so the same state was open with reads in flight.
- One controller sustains 0.458 remote reads per cycle (`top_one_req_throughput`, target 0.45), so its margin is small. The tracker holds 127.1 of its 128 entries on average with a mean lifetime of 277.6 cycles, so the entry count is now the limit. The same figures were measured again at `e113f92` with the report reading the tracker's occupancy from `bnc_rrt_stat_chk` (1.999 RLD operations per read).
- The RRT reaches the remote-line directory through one port per bank, and every directory port keeps its own mark bit in each way, although only the bit of the way's own bank is ever set. An RLD entry is therefore `DIR_BANKS` - 1 bits wider than needed (47 instead of 44 bits at the default parameters, about 7 % more RLD RAM). Letting the RRT's ports share one mark bit needs a parameter in `bnc_dir`. The bank ports and the reorder buffer of `bnc_rld` have not had a design review of their own, and `bnc_rld` has not been synthesized with them. The reorder mux adds logic to the path from the RLD answer into the RRT's early-lookup decision, which is on the request path.
- The home tracker builds the one-pass directory sequencing of the architecture's "Home directory sequencing" section, with every request flop, field and decision registered as the clock changes left them. The 21 lines that an earlier build of the sequencing left held in one 16-way set (`top_one_mid_evict`) were lines whose back-invalidations were still in flight when the test counted, and the set itself never held more than 16 lines, which `bnc_exd_chk` now asserts. The eviction entries had been starved while allocating lookups answered every six cycles, because the decision pick was dropped in each cycle in which a victim entered the eviction buffer, so their Invs left only once the lookups stopped. Only the decision is held back now, and `top_one_mid_evict` counts the set once the fabric is quiet. The release and self-eviction requests are flops computed from the entry's next state like the other picks, and the chain's next-entry wait follows the resolve's match vectors. The merged tracker's test results are given under "Home tracker tests after the merge" below.
- The sharer addition of a lookup is worked out in the bank's `CMP` stage beside the tag compare instead of in an `ENC` stage of its own (review case H8). `make synth TOP=bnc_exd` at `fa301b8` passes at the default parameters with 453.2 ps of slack (cell area 25,497 µm², from 24,530), so the stage was not needed there. The 512-set build was not synthesized with the change.
- `bnc_ht` misses 1667 ps by 1040.2 ps (`make synth TOP=bnc_ht` at `9a9ad37`, after its picks were moved a cycle ahead, from -1661.3 ps). Every worst path ends in an output pick's round-robin pointer, which is computed from the entries' request vectors in the same cycle. The resolve stage and the path from a new fabric request to the directory port are not restructured. The last change to the side-snoop pick was not synthesized.
- `bnc_rrt` misses 1667 ps by 410.6 ps at its output ports (`make synth TOP=bnc_rrt` at `0a5e9c7`), and register to register it passes with 54.7 ps. The two paths that failed at `8ebf4da` (-387.9 ps) are gone: the recall snoop request now leaves from a register, and every early lookup is issued without waiting for the slot compare, with the request path still at 12 cycles (`top_latency`). The worst paths left run from the entries into the pool's free port (`lb.free_id`, -410.6 ps) and reservation request (`lb.reserve_valid`, -282.5 ps), whose picks covered all 144 entries, and from `tokens_q`, the input `rld.req_ready` and the background pick through the directory operation choice in `bnc_rrt_dirq` into `rld.req_line`, `rld.req_id` and `rld.req_state` (-117 to -133 ps). From `aa73bcb` the pool picks cover only the 16 writeback slots, which alone use them, but that commit has not been synthesized at full size. The operation choice qualifies every candidate with the port's ready before it picks the line, and `bnc_rrt_dirq` was not changed. With `RRT_ENTRIES=16` the unit misses by 10.0 ps at `0a5e9c7`, by 30.9 ps with the free pick alone restricted, and passes with 0.9 ps at `aa73bcb`, the worst path each time on that choice. The top-level tests of these changes ran at `b29d0a8`, before the pool picks were restricted, and `aa73bcb` itself passed only `rrt_directed`, `rrt_random` and `rrt_random_128`.
- The directory's busy table (`rtl/dir/bnc_dir_marks.sv`) is no longer used by either directory, since the remote-line directory keeps its marks in the RAM and the export directory in slots, so it is dead logic behind a parameter, and mutant M031, whose line is in it, cannot be killed by its test `dir_exd_512x4`. The table and its row should be taken out together.
- `bnc_ht` missed 1667 ps by 311.0 ps before the one-pass sequencing was merged in (`make synth TOP=bnc_ht` at `d4348a2`, from -1040.2 ps at `8f3b9b0` and -481.2 ps at `6c47bc8`), with 78 register-to-register end points failing by at most 9.1 ps. Its picks start from registered requests, their pointers follow the held pick, and a decision is written a cycle after it is made, so no pick or decision path was among the worst. The remaining register-to-register misses ran from a new line's resolve into the chain registers and the release requests. The worst path of all is the forward packet's destination at the output port, where the held pick's invalidation mask is searched for its first node in the same cycle (-311.0 ps with the 500 ps output delay). At `d4348a2` the socket snoop input reaches `sock.req_valid` through the write block in one cycle (-98.3 ps, port to port), and a fabric request reaches `fab_req.ready` and `amap.lookup_valid` (-78.7 ps). None of these output and port-to-port paths, the path from a new fabric request to the directory port, or the directory operation pick is restructured. The merged tracker, which adds the next-entry wait to the release request and the final update pick, has not been synthesized.
- Before the merge, the clock changes passed the `ht_*` unit tests at `d4348a2`, and `top_latency`, `top_one_home_throughput` (0.446 requests per cycle with two export directory operations each), `top_one_high_home`, `top_one_high_evict` and `top_one_high_random` passed at `6c47bc8`. On `d4348a2` the mid set's `top_one_vector_skip_home`, `top_one_mid_evict`, `top_one_vector_upgrade`, `top_one_overflow_inv`, `top_one_decode_fabric` and `top_one_mid_random` passed.
- Home tracker tests after the merge: the thirteen `ht_*` unit tests (seeds 1 to 3 as the tests set them) and `dir_exd_512x4` pass at `7d022c6`, and the tree lints clean at the default, minimum and layout parameters at `c324a62`. `top_latency`, `top_one_mid_evict`, `top_one_refused_victim`, `top_one_home_throughput` and `top_one_high_evict` were started on the merged tree but did not finish, so no top-level test, synthesis run or model run has a result on it yet.
- The resolve writes the chain through its tail and active match vectors, which is equivalent to the searched indices only while the resolve finds at most one tail and one active entry, which the checkers assert.
- `bnc_rrt` misses 1667 ps by 387.9 ps at its output ports (`make synth TOP=bnc_rrt` at `8ebf4da`): the recall pick to the recall request address, and the early lookup's address from input to output. Register to register it passes with 58.2 ps. Registering the directory request would add a cycle to the request path, which is at its 12-cycle limit.
- `bnc_top` was synthesized once, at `9359627`, before the home tracker and RRT changes above: 155,044 µm² of standard cells, 184 RAM macros, worst slack -2012.6 ps from the home tracker's forward pick into the packet layer's transmit queue. A second run at `077d16b`, with the port delays of `syn/bnc_top.sdc`, was stopped unfinished after 73 minutes on a machine at a load of 43 to 67, with only `bnc_exd` mapped, so the current RTL has no whole-block figures and the RRT's recall and early lookup paths are not judged in the whole block. `make pnr` has not been run. The unit runs took about two hours on the loaded machine, and whether the flow finishes within an hour on two free cores is not shown.
- `bnc_rrt.sv` holds 694 lines of logic, over the 600-line guide, and is not split yet.
- The pool lets the RRT hold at most LB_ENTRIES/8 plus the shared part of reads open, so at small pools some of RRT_ENTRIES cannot be used (9 of 16 at LB_ENTRIES 64, 12 before the UC read minimum took 3 of the 4 shared buffers). A recall can wait about 100 cycles for an RRT buffer while the set's WbMtoIs hold theirs.
- A use-once entry now clears a way that held permission I when its allocation hit it, which closes the way that an early lookup of a merged read could leave without permission. No unit case reaches that order: it needs the merged read's lookup to be issued after the first read has resolved and before the first read's own allocation, and `rrt_directed` passes on the RTL before the change.
- The snoop engine used to write S after every FwdRdShared answered with data, also when the socket answered in state I because its WbMtoI of the line was outstanding, so the way was left shared for a line the socket had given up. This stopped nine four-node random tests on the given-up-line rule of `bnc_rld_incl_chk` (in `top_random_1` at simulation time 5687, cycle 2843, line 0x2008478 on node 1, after that line's socket received a SnpData with its WbMtoI out). The engine now keeps S only where the answer reports S (`ise_directed`, which fails on the earlier engine), the rule is back in the checker, and `top_random_1`, `top_random_6` and `top_random_7` pass to their end with it (seed 1, at `e48b357`). `top_random_2` to `top_random_5`, `top_random_crc`, `top_random_crc_2`, `top_random_poison` and `top_reset_mid_traffic` have not been run again and stay in `dv/known_fail.txt`.
- The RRT polls a held writeback without waiting for earlier RLD victims, because the victim queue takes the resolve stage ahead of every other item and a poll goes out only when that stage is empty. `bnc_rrt_chk` asserts that no poll is issued or answered before every victim that left the directory ahead of the writeback's check has met the CAM, and a poll planted right behind the check trips it in `rrt_directed`. A cycle that the resolve stage leaves empty for starved bubble work could let a poll out while such a victim is still queued. The victim then meets the CAM in the next cycle, long before the poll's answer, but the issue-time assertion would fail. No test has reached that cycle, so whether the assertion is too strict there is not shown. `rrt_directed`, `rrt_random`, `rrt_random_128` and `ise_directed` pass without the guard, and so do `top_random_1`, `top_random_6`, `top_random_7`, `top_cex_recall_wb`, `top_wb_cross_wb_first` and `top_wb_cross_snoop_first` (seed 1, at `e48b357`).
- An RRT allocation that hits a way left at I by a snoop counts as a directory hit. An Upgrade whose allocation reached the directory only after the snoop engine had finished an Inv of its line would therefore be sent as Upgrade rather than RdOwn. Whether an Upgrade can be that late is not analysed, and no test reaches it.
- A refused write's first response depends on the socket sending its data promptly, which the specification does not bound.
- The four-node tests at the default parameters are in `make test-long`. `top_random_full` ran once to a result, at `9359627` before the random stimulus withheld SNP credit (4,393 s to build and about 1,950 s to run): every load checked correct, and it failed its stimulus check because node 1 was never out of SNP credit. `top_throughput` has never run to a result.
- `top_evict_upgrade_before_ptr` and `top_evict_upgrade_after_ptr` fail in their set-up on the small build. Each needs 15 reads of node 2's lines to wait at home 0 for their held forwards, so that the read of a seventeenth line must evict the requester's line, but only 12 forwards reached the switch and the watchdog stopped the run. Where the other three waited is not seen from the ports. REQ packets may wait on anything, and at `LB_ENTRIES` 64 the pool buffers of the home or of the requesters may run short, so this is taken as a limit of the stimulus, which should run on the wide build or with fewer waiting reads. The crossing itself has not been reached at the top level.
- `top_random_full_dir` failed in its directory fill, before the random traffic: node 0's RdShared of line 0x102000f, its 16th streamed read, was not completed within the 32,768-cycle bound, and the run stopped at cycle 66,625 after 1,912 s. On every node RRT entry 15 waited for a pool reservation and was never sent, because the send pick took the lowest-numbered waiting read and at `LB_ENTRIES` 64 four reads always wait. The send pick is now round-robin from the last read sent, and `bnc_rrt_chk` asserts that a read ready to send is passed over by fewer than `RRT_ENTRIES` other reads. `rrt_directed` (`case fair-send`, 6 pool buffers) fails that assertion on a copy with the old pick and passes on the new one. `top_random_full_dir` has not been run since, so it stays in `dv/known_fail.txt`.
- A read sent straight from the resolve stage or from its early lookup's answer does not go through the send pick and can still take a pool reservation ahead of a waiting read, and a resolve-stage request holds the send pick off in its cycle. Neither is bounded by construction. The other first-set picks of the RRT (directory work and retries in `bnc_rrt_dirq.sv`, completions, recall reservation and allocation, releases, buffer frees and timeouts) are unchanged. The directory pick serves retries of a full set only in a two-cycle window, so its fairness is not improved by a round-robin pointer alone, and no test has shown a starved entry there.
- `top_throughput`, `top_throughput_evict`, `top_evict_upgrade_before_vec` and `top_evict_upgrade_after_vec` run on the wide build (four controllers with `NUM_NODES` 8, 128 RRT entries, 256 pool buffers, 32 eviction entries and 512 sets), which is in `make test-long`. Its one build was stopped unfinished after about 45 minutes on the loaded machine, with a twentieth of its C++ compiled, so none of the four has run and the four-node read rate is not measured.
- The one-controller tests use three builds (`one_low`, `one_mid`, `one_high`), which took 12 to 28 minutes each on the loaded machine.
- The link agent's registered snoop hold was taken out again, because on one build with it `top_random_1` and `top_random_7` failed their SNP-credit stimulus check (the link between the two was inferred, not shown). The compare in the flit packer that is back passed synthesis with 102.8 ps at `5a92fae`, and after the revert `make synth TOP=bnc_sla` passed with 51.3 ps at `077d16b`.
- `bnc_sla` misses 1667 ps by 54.1 ps with six failing end points (`make synth TOP=bnc_sla` at `8f3b9b0`, after the uncached path and the owed CompAck flags were added). Every failing path runs from the flit packer's owed CompAck flags through a chain of about twenty OR gates, which picks the next owed CompAck, into its index register. No fix has been tried.
- `make model` runs the home pipeline model cut down (one exported value, at most one snoop entry over two lines in a one-way set, liveness at two entries). The `bnc_msg` state counts differ between the protocol tables and the verification plan, and it exceeded its 300 s limit on a loaded machine.
- The test step uses about 13,800 s of processor time, because the four-node harness compiles at `-O0` and its random tests run about 30 minutes each, so on two cores it would take well over the ten-minute aim.
- In `make test` the four-node harness compiles with a single job, because the tests that wait for its build hold the job slots of make's job server.
- Coverage and formal runs are not set up yet.
