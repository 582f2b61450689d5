# Kashan-HNF

Kashan-HNF is a fully coherent home node in SystemVerilog, in the style of an
AMBA CHI HN-F. It serves eight RN-F and four RN-I ports, drives two 256-bit
SN-F ports, and keeps coherence with an inclusive snoop filter of 32,768
entries and a 64-entry point-of-coherence tracker. The port behaviour and the
flows are specified in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`.

## Block diagram

```
   RN-F 0..7   RN-I 8..11                                    SN-F 0, 1
   REQ RSP DAT REQ RSP DAT                                   REQ DAT / RSP DAT
       |   ^ SNP   |   ^                                         ^      |
       v   |       v   |                                         |      v
 +-----------------------------------------------------------------------------+
 | kh_link   credited channels, link activation, ingress FIFOs, egress merge,  |
 |           forward FIFOs for direct cache transfer                           |
 +-----------------------------------------------------------------------------+
       | REQ          | CompAck, SnpResp      | data             ^ REQ   | RSP, DAT
       v              v                       v                  |       v
 +-----------+  +--------------------+  +-------------+   +-----------------+
 | kh_admit  |->| kh_pocq            |->| kh_dbuf     |<->| kh_mem          |
 | QoS,      |  | 64 entries, hazard |  | 32 line     |   | 2 x 32 slots,   |
 | retry,    |  | CAM, wait lists,   |  | buffers,    |   | speculative     |
 | PCrdGrant |  | flow engines,      |  | byte merge, |   | reads, DMT,     |
 +-----------+  | victim contexts    |  | poison      |   | far atomics     |
                +--------------------+  +-------------+   +-----------------+
                 |   |      ^    |  |          ^
                 |   v      |    v  v          |
                 | +-----------+ +---------+ +---------+
                 | | kh_sf     | | kh_snp  | | kh_amo  |
                 | | 4 banks,  | | snoops, | | atomic  |
                 | | SECDED,   | | fwd     | | ALU     |
                 | | victims,  | | snoops  | +---------+
                 | | sweeps    | +---------+
                 | +-----------+
                 v
          +-----------+   +---------------------+   +---------------------+
          | kh_excl   |   | kh_pwr              |   | kh_regs             |
          | monitors, |   | disconnect, ways,   |   | APB, error log,     |
          | streams   |   | macro power, Q-Chan |   | counters, interrupt |
          +-----------+   +---------------------+   +---------------------+
```

## Features

The features below are built and tested at the top level.

- Credited REQ, RSP, SNP and DAT channels on every port, with the link
  activation and deactivation handshake, credit return, and reset as a link
  abort. RN REQ and DAT channels grant 3 credits, which cover their credit
  loop at one flit a cycle, and SN-F DAT and RSP channels 4.
- Admission over twelve request ports in two lanes, two QoS classes, a cap
  on the low class, RetryAck, and PCrdGrant sent as soon as an entry is
  free or only awaits its CompAck (`test_retry`, `test_bandwidth`). Each
  request is checked and classed when its flit arrives, and the result is
  kept beside it in a two-slot request head, so a change of the QoS
  threshold applies to requests that arrive after the write
  (`test_regs.QosThresholdAtArrival`).
- A 64-entry tracker with a two-port hazard CAM, same-line wait lists in
  arrival order, round-robin lookups in each snoop-filter bank with a stated
  wait bound (`test_fairness`), and one flow engine per entry for every
  read, CopyBack, write, maintenance and atomic request of the
  specification.
- A 32,768-entry, 16-way inclusive snoop filter in four banks of four
  single-port macros, with a three-stage lookup pipeline, a bypass of pending
  row writes, SECDED per entry, a damaged-set table, pseudo-LRU victims, a
  16-entry victim buffer with back-invalidation and take-back, and
  background sweeps for node clean-up and way changes. Every node sweep
  recounts the occupancy that drives way shutdown (`make test-sf`).
- Snoop multicast to the presence vector, response collection, and direct
  cache transfer: a read that finds a single U owner is forwarded by
  SnpOnceFwd, SnpNotSharedDirtyFwd or SnpUniqueFwd, and the owner's data
  passes to the requester without buffering. CompData that no forward asked
  for is dropped and logged as a stray (`test_dct`, `make test-link`).
- Speculative ReadNoSnp at allocation, direct memory transfer, and WriteNoSnp
  with DBID handling on both SN-F ports.
- 32 line buffers with byte masks, merge priority (requester over snoop
  over memory data), poison per 64 bits, and three buffers per atomic so
  that InitialData, TxnData and NewData stay apart.
- Requester isolation: a requester that withholds its DAT credits holds up
  neither SN-F read data, whose beats are parked per slot, nor line-buffer
  data, which leaves through a send queue per RN port that the tracker fills
  only while it has room (`test_slow_consumer`).
- Near and far AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare in
  both byte orders, executed by a three-stage atomic ALU or forwarded to the
  SN-F by region (`test_atomics`, `make test-amo`).
- An exclusive monitor for each of the 64 RN-F logical processors, and
  ordered write streams and ReadReceipt for the RN-I ports
  (`test_exclusive`).
- Coherency connect and disconnect with a snoop drain and a clean-up sweep,
  in which a node that a lookup counted is snooped and awaited even when its
  SYSCOREQ falls in that cycle, snoop-filter way shutdown from 16 to 8 to 4
  ways and back, forced or driven by occupancy, with macro retention or off
  states, and the Q-Channel (`test_power_disconnect`, `test_power_ways`,
  `test_power_qchannel`).
- The APB register block with the configuration fields, live status, a
  first-error log with a saturating count per error kind in which no error
  is lost, event counters and the interrupt (`test_regs`, `test_errlog`,
  `test_counters`).
- Clock gates per tracker entry, victim context, line buffer, receive
  channel and pipeline, and for the shared logic of the tracker, the line
  buffers, the snoop filter, the register block and the memory requester's
  error report, each driven by its clock enable from flops or a few gates,
  with assertions that no gated register changes while its enable is low.
  The gate wrapper holds every gate open during reset. What stays on the free-running clock, and why, is listed in
  microarchitecture section 10. `make mutants` shows that dropping a term of
  each gate's enable is caught by those assertions (`dv/mutants/gating.tsv`).

## Measured results

Each figure below was measured by the named test, which `make test` runs,
or by the named make target. The targets are those of the requirements and
apply to the full build.

| Target | Requirement | Measured | Test or target |
|---|---|---|---|
| Read bandwidth, all RN-F random ReadShared to uncached lines, SN-F latency 40, seeds 1 to 10 | at least 85% of the two ports | lowest 86.8% (87.2, 87.0, 87.3, 87.0, 87.1, 87.1, 87.3, 86.8, 86.9 and 87.3% on seeds 1 to 10) | `make bandwidth-seeds` |
| SF miss to ReadNoSnp at the SN-F port, unloaded | within 6 cycles | 4 cycles | `test_latency.LatencySfMiss` |
| Single-owner hit to its forwarding snoop at the RN-F port, unloaded | within 8 cycles | 8 cycles | `test_latency.LatencySingleOwnerHit` |
| SF macro enables per request, mixed trace at quarter load, 16 ways | at most 4.5 | 3.08 | `test_sf_activity.SfActivity16Ways` |
| SF macro enables per request, mixed trace at quarter load, 4 ways held from reset | at most 1.3 | 1.13 | `test_sf_activity.SfActivity4Ways` |
| SF macro enables per request, mixed trace at quarter load, after a forced shrink from 16 to 4 ways through `SF_WAY_CTRL` | at most 1.3 | 1.13 | `test_power_ways.ActivityAfterShrink` |
| Tracker, buffer and pipeline clock enables low after the last completion | within 32 cycles | met in every test | checked at the end of every test |
| Worst setup slack at 360 MHz (2.78 ns), ASAP7 slow corner, after synthesis, full build | no negative slack | -169.1 ps, 62 failing endpoints, the same on two runs (missed, see known issues) | `make synth` |
| The same, reduced build | no negative slack | -83.9 ps, 5 failing endpoints, the same on two runs (missed, see known issues) | `make synth CFG=reduced` |
| Layout of the reduced build, block by block, at 360 MHz, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | 13 of 13 blocks pass (table below) | `make pnr` |
| Routed netlists equal to their RTL | proved | 13 of 13 proved | `make eqcheck` (run by `make pnr`) |
| Synthesized reduced netlist runs a top-level test | passes | `test_smoke` passes | `make netlist-sim` |
| Synthesized reduced netlist out of reset from an unknown start | every control output known | passes | `make netlist-xcheck` |
| Line and branch coverage of the RTL (Verilator's line and branch points) | at least 90% each | 99.8% of lines (1,884 of 1,888 points), 98.3% of branches (1,186 of 1,206), under Verilator with every test and unit testbench passing; 322 of 383 cover points hit, every hole with its reason | `make coverage` |
| Formal properties | proved at small sizes | 42 of 42, of which 6 bounded (depth 7 to 8) in the CAM, snoop-unit and line-buffer proofs | `make formal` |
| Mutants (deliberate test bugs) | none surviving, at most two waived | 69 killed, 3 proved equivalent, 3 equivalent and waived with their arguments, none surviving; 25 of 25 clock-enable faults caught by their hold assertions | `make mutants` |

The single-owner hit is measured on the forwarding snoop and meets its
limit with no margin. The first 4-way figure is taken with the way count
held at 4 from reset through the configuration net, the second after the
power manager has shrunk the snoop filter during the test.

The layout figures below were measured by `make pnr` on the RTL of this
release. Cells are those of the laid-out block with its clock tree and
buffers, without fill and tap cells, slacks are in ps, and the time is that
of the layout of one block on two threads, with other work on the machine.
The blocks are listed in microarchitecture section 13.4.

| Block | Cells | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Time (s) | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| admit | 18,332 | 2,011 | 45% | 35.4 | 47.1 | 538.4 | 19.8 | 0 | 140 | proved |
| pocq | 81,920 | 8,922 | 50% | 133.3 | 63.2 | 578.0 | 18.1 | 0 | 734 | proved |
| excl | 26,951 | 2,843 | 64% | 782.1 | 65.8 | 900.6 | 18.6 | 0 | 125 | proved |
| snp | 33,005 | 3,581 | 62% | 666.0 | 57.7 | 851.4 | 17.8 | 0 | 150 | proved |
| mem | 108,512 | 13,373 | 61% | 107.4 | 61.0 | 576.6 | 7.4 | 0 | 588 | proved |
| dbuf | 98,590 | 11,714 | 12% | 107.9 | 120.0 | 579.2 | 11.3 | 0 | 917 | proved |
| amo | 26,975 | 3,003 | 63% | 802.9 | 44.4 | 907.9 | 16.0 | 0 | 150 | proved |
| pwr | 1,078 | 108 | 66% | 808.5 | 41.8 | 1,358.1 | 20.5 | 0 | 117 | proved |
| regs | 23,218 | 2,518 | 65% | 808.4 | 26.1 | 1,358.6 | 17.2 | 0 | 124 | proved |
| sf_bank | 34,111 | 10,047 | 41% | 139.9 | 33.3 | 611.6 | 19.2 | 0 | 363 | proved |
| sf_vb | 11,657 | 1,279 | 51% | 220.2 | 68.3 | 630.5 | 20.1 | 0 | 102 | proved |
| link_dat_merge | 86,848 | 9,343 | 46% | 246.8 | 89.4 | 628.8 | 3.7 | 0 | 408 | proved |
| link_rx_dat | 12,146 | 1,377 | 73% | 852.3 | 54.3 | 933.0 | 19.4 | 0 | 112 | proved |

Every net of every block is routed. The netlist checks ran on the reduced
netlist of `make synth CFG=reduced` above, with the cell and macro models
and without delays.

The random modules (`test_random`, `test_random_seeds`, `test_random_init`)
were run under the simulator on seeds 1 to 49 each by
`dv/scripts/seed_sweep.sh`, on the RTL before most of the timing changes of
this release. The
four failures found were faults of the testbench and its reference model,
each fixed with its seed kept as a test (CHANGELOG). Seeds 1 to 26 ran
before those fixes, and every seed that failed passes after them.

## Running

The test command, used by CI, is

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator (`-Wall`) and slang on both builds, `make test`
runs the unit testbenches under `dv/unit` (snoop filter, tracker, memory
requester with the line buffers, atomic unit, exclusive monitor, links,
power manager, register block) and every top-level module under
`dv/tests`, and `make elab` checks the elaborated design for latches, loops
and undriven or multiply driven nets. `make coverage` runs the testbench
under Verilator and fails under 90% line or branch coverage of `rtl/` or on
a cover point that is never hit and has no listed reason
(`dv/coverage/README.rst`). `make formal` runs the SymbiYosys proofs of
`dv/formal` and fails on any failed or undecided proof (microarchitecture
section 12.1, `dv/formal/results.rst`). `make mutants` runs the deliberate
test bugs of `dv/mutants/mutants.tsv` against their tests and the
clock-enable faults of `dv/mutants/gating.tsv` against their hold
assertions.

`make test TESTS=test_flows` runs one module, and `SEED=N` moves every test
to other random stimulus. `make bandwidth-seeds` runs the read bandwidth on
seeds 1 to 10. `make model` runs the two protocol models, outside CI, and
`dv/scripts/seed_sweep.sh` runs the random modules over many seeds. `make
synth` synthesizes the full build onto ASAP7 at the slow corner and prints
the worst setup slack and the failing paths grouped by unit, `make synth
CFG=reduced` does the same for the reduced build, and both fail while the
slack is negative. `make area` prints cells, registers and area per unit of
the last synthesis. `make pnr` lays out the reduced build block by block
(the whole reduced build is past 500,000 cells, so each unit is laid out
alone, the snoop filter as one bank and its victim buffer, and the link's
data merge at two of its twelve ports), `make eqcheck` proves each routed
block equal to its RTL, and `make netlist-sim` and `make netlist-xcheck`
run a top-level test and the reset check on the synthesized netlist.

On a clean clone with eight cores and an empty HOME, `.ci/run` (the
packages, then the six targets above) took 41 minutes, with layout and
bandwidth runs on the machine beside it. Every target passed except
`make coverage`, in which `test_dct.ForwardedReadOnceBeforeBackInvalidation`
timed out under Verilator, because it set its way count through the
testbench's force, which the coverage build does not have. The test now
sets it through `SF_WAY_CTRL`, and `test_dct` and `make coverage` were run
again on the final tree and passed. The whole of `.ci/run` was not
repeated.

The tools needed are Verilator, slang, Yosys with eqy and SymbiYosys, the
team's simulator and synthesis tools (see `tools/README.rst`), and the
Python packages of `dv/requirements.txt`, which `.ci/run` installs in a
private environment.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file list `kh_hnf.f` |
| `dv/` | cocotb and pyuvm testbench, reference model, tests, unit testbenches, mutants, coverage, formal proofs |
| `model/` | Murphi models of the protocol and of the snoop-filter pipeline |
| `doc/` | Interface specification, microarchitecture, design review, protocol models |
| `sw/` | Register header |
| `syn/` | Synthesis constraints and settings, layout settings, simulation models of the RAM macros |
| `tools/` | Commands of the team's tools |

Every feature of the requirements is built. The changes by release are in
`CHANGELOG.md`.

## Known issues

Each line gives the issue and its reason or the figure measured. Failing
tests would be listed in `dv/known_failures.txt`, so that CI reports them
without failing, and none is listed.

- The clock is missed after synthesis, after two rounds of timing changes.
  The full build's worst setup slack is -169.1 ps with 62 failing
  endpoints (`make synth`), every one from a tracker entry's state: four
  into the direct snoop's count of line buffers in use, 56 into entry
  clock-gate enables held to the period less the 180 ps lead of the gate's
  clock (worst -89.4 ps), and one each into the line buffers and the atomic
  unit. The reduced build's worst slack is -83.9 ps with 5 failing
  endpoints (`make synth CFG=reduced`), the same buffer count and one path
  into admission's reject arbiter. Synthesis moves untouched paths by up to
  about 265 ps between builds, and the best builds made on the way reached
  -51.7 ps (full) and +52.8 ps (reduced) (microarchitecture section 13.2).
  Every block of the reduced build meets the clock at both corners after
  layout.
- The clock-gate enable margin of 180 ps was measured on one block (the
  atomic unit). It stays in force after clock tree synthesis, where the
  real lead is also timed, so the layout's enables are pessimistic by about
  that much.
- The tracker and the memory requester are laid out whole although they
  synthesize to 50,554 and 42,396 cells at the reduced sizes, above the
  40,000 cells past which the requirements allow smaller units. Hold buffers are about half of the
  laid-out cells of the memory requester and the line buffers, because the
  100 ps clock uncertainty applies to hold and the flow repairs hold to a
  20 ps margin.
- The netlist run does not observe clock enables, SF macro enables or error
  events, because the netlist keeps no internal names.
- Three surviving mutants are waived as equivalent, each with its argument
  in `dv/mutants/waived.txt`, because no proof of them runs. M27 moves a
  replay within its bound, M45 sets a reset value that is overwritten before
  it is read, and M20 reads one step past the slot array, which the proof's
  front end folds into constants.
- The CAM, snoop-unit and line-buffer release proofs are bounded (depth 7,
  8 and 7). The snoop unit's report bound, kh_mem's slots, admission's
  credit counts, the SF lookup bound and the clock-gate hold of the
  data-path units are not proved (microarchitecture section 12.1).
- Verilator 5.052 reads the past value of a net declared inside a generate
  loop from the loop's first copy, and applies two nonblocking assignments
  made to one variable in one time step by a task that waits on a clock in
  source order. The design and testbenches avoid both, and `make coverage`
  fails on a property that samples a loop-local net late
  (`dv/coverage/README.rst`). Nothing checks the second pattern. 61 cover
  points are never hit, each with its reason in `dv/coverage/holes.txt`.
- The random modules ran over 49 seeds each, not the 200 that were planned,
  for lack of machine time, and only under the team simulator. kh_mem's
  request-hold assertion, which fired once in an early random run, did not
  fire in them or in any other run.
- `.ci/run` took 41 minutes with other work on the machine, past the aim of
  about half an hour. `make coverage` takes about 25 minutes of it, most of
  that the Verilator build of the top.
- A credited resend may wait at the head of its REQ ingress queue until an
  entry's CompAck arrives, which also holds the port's later requests, high
  class included. No bound is asserted, because the wait is the requesters'
  CompAck delay (design review R2).
- Direct cache transfer is chosen only at the lookup result, while the
  requester has room for a line in its forward FIFO. Other single-owner
  reads use the non-forwarding snoop.
- A forwarded ordered ReadOnce can reach an RN-I short of RSP credits before
  its ReadReceipt (design review D1).
- A back-invalidation's snoop list is fixed when its victim is evicted, so a
  node that reconnects before the snoop leaves receives an extra
  SnpCleanInvalid, which it answers with I.
- After an uncorrectable entry whose presence bits read wrong, the SF
  occupancy is off by one per such entry until the next node clean-up sweep
  recounts it, and the count lags by two cycles (interface section 9.2).
- A far atomic whose snoop response and dirty-data write both carry errors
  was once seen to log one event. `test_atomics.FarAtomicSnoopAndWriteErrors`
  passes singly and with eight at once, and no fix was made for it.
- `ERR_COUNT` saturation is not reached in simulation. Counter wrap is
  tested only by preloading a counter in the register unit testbench.
- The reference model cannot see when a lookup happens, so for a node whose
  SYSCOREQ falls it accepts a snoop or no snoop for any request sent up to
  the cycle of the fall, a window slightly wider than the specification's.
- `test_regs.QosThresholdAtArrival` pins the early side of the threshold
  change (a flit valid in the write's access phase keeps the old class),
  but not the late side to the cycle: a design that applied the new
  threshold up to about four cycles late would pass it.
- The protocol models leave out the speculative reads of plain reads,
  correctable errors, node and clear sweeps, forwarding snoops, exclusives
  and the two admission lanes, and the way-shutdown run has no injected
  error (`doc/protocol_model.rst`).
- kh_hnf.sv, kh_sf_bank.sv, kh_link.sv, kh_pocq_entry.sv and kh_admit.sv
  are past the house limit of about 600 lines of logic per file.
- Tests of the full build assume 64 tracker entries, and the bandwidth target
  cannot be met by the reduced build's 16 entries. Only `test_reduced` and
  `test_regs_reduced` run on the reduced build in CI.
