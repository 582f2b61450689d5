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
  free or only awaits its CompAck (`test_retry`, `test_bandwidth`).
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
  both byte orders, executed by a four-stage atomic ALU or forwarded to the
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
  What stays on the free-running clock, and why, is listed in
  microarchitecture section 10. `make mutants` shows that dropping a term of
  each gate's enable is caught by those assertions (`dv/mutants/gating.tsv`).

## Measured results

Each figure below was measured by the named test, which `make test` runs,
or by the named make target. The targets are those of the requirements and
apply to the full build.

| Target | Requirement | Measured | Test or target |
|---|---|---|---|
| Read bandwidth, all RN-F random ReadShared to uncached lines, SN-F latency 40, seeds 1 to 5 | at least 85% of the two ports | lowest 84.9% on seed 2 (85.3, 84.9, 85.2, 85.4 and 85.1% on seeds 1 to 5; missed, see known issues) | `make bandwidth-seeds` |
| SF miss to ReadNoSnp at the SN-F port, unloaded | within 6 cycles | 4 cycles | `test_latency.LatencySfMiss` |
| Single-owner hit to its forwarding snoop at the RN-F port, unloaded | within 8 cycles | 8 cycles | `test_latency.LatencySingleOwnerHit` |
| SF macro enables per request, mixed trace at quarter load, 16 ways | at most 4.5 | 3.08 | `test_sf_activity.SfActivity16Ways` |
| SF macro enables per request, mixed trace at quarter load, 4 ways held from reset | at most 1.3 | 1.13 | `test_sf_activity.SfActivity4Ways` |
| SF macro enables per request, mixed trace at quarter load, after a forced shrink from 16 to 4 ways through `SF_WAY_CTRL` | at most 1.3 | 1.13 | `test_power_ways.ActivityAfterShrink` |
| Tracker, buffer and pipeline clock enables low after the last completion | within 32 cycles | met in every test | checked at the end of every test |
| Worst setup slack at 360 MHz (2.78 ns), ASAP7 slow corner, after synthesis, full build | no negative slack | -192.1 ps, 691 failing endpoints (missed, see known issues) | `make synth` |
| The same, reduced build | no negative slack | -149.0 ps, 127 failing endpoints (missed, see known issues) | `make synth CFG=reduced` |
| Line and branch coverage of the RTL (Verilator's line and branch points) | at least 90% each | 99.7% of lines (1,872 of 1,877 points), 98.2% of branches (1,151 of 1,172); 319 of 378 cover points hit, every hole with its reason | `make coverage` |
| Formal properties | proved at small sizes | 35 of 35, of which 3 bounded (depth 7 to 8) | `make formal` |
| Mutants (deliberate test bugs) | none surviving, at most two waived | 68 killed, 4 proved equivalent, 3 equivalent and waived, each with its argument, none surviving; 25 of 25 clock-enable faults caught by their hold assertions | `make mutants` |

The single-owner hit is measured on the forwarding snoop and meets its
limit with no margin. The first 4-way figure is taken with the way count
held at 4 from reset through the configuration net, the second after the
power manager has shrunk the snoop filter during the test.

The layout and netlist checks run outside CI and were last run on the RTL
before this release's timing changes, so their figures are not those of the
current RTL. On that RTL `make pnr` laid out 11 of the 13 blocks of the
reduced build with every net routed, no router DRC violation and no negative
setup or hold slack at both corners, `dbuf` and `mem` excepted (see known
issues), `make eqcheck` proved all 13 routed blocks equal to their RTL,
`make netlist-sim` passed `test_smoke` on the synthesized reduced netlist,
and `make netlist-xcheck` found every control output known out of reset from
an unknown start. The figures of each block are in microarchitecture section
13.4.1.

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
seeds 1 to 5. `make model` runs the two protocol models, outside CI, and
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

On a clean clone with eight cores, `.ci/run` (the packages, then the six
targets above) took 29 minutes on the tree before its last fixes, with
other work on the machine. In that run every target passed except
`make coverage`, which met a Verilator-only assertion fault that is now
fixed, and two mutant rows that now point to the tests that catch them.
Coverage was then rerun alone on the final tree and passed, with two more
disconnect cases listed as failing under Verilator only.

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

- The clock is missed after synthesis. The full build's worst setup slack
  is -192.1 ps with 691 failing endpoints (`make synth`), nearly all of
  them inside the links, from one port's registered request head through
  admission's pick and ready into every port's head register, and a few
  from the tracker into the line buffers and the atomic unit and from the
  memory requester into the tracker. The reduced build's worst slack is -149.0 ps with 127
  failing endpoints (`make synth CFG=reduced`), from the register block's
  QoS threshold into the links' request buffers, inside the atomic unit and
  inside the snoop filter. A build of the same design
  before the last link changes reached -25.0 ps with 44 failing endpoints,
  and unchanged paths move by up to about 150 ps between builds
  (microarchitecture section 13). The figures come from the synthesized
  netlist with ideal clocks, so clock-gate enables lose the insertion delay
  of their gates' clock trees later.
- Layout (`make pnr`) was run only on the RTL before this release's timing
  changes and has not been rerun on the current RTL. There, the line
  buffers missed hold at the fast corner by 12.4 ps and the memory
  requester by 5.5 ps after routing. The 100 ps clock uncertainty of the
  constraints applies to hold as well, so hold buffers are a third to two
  thirds of the laid-out cells. The tracker is laid out whole at 50,000
  cells, above the 40,000 of the requirements.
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
- Under Verilator only, `test_power_disconnect.SnoopQueuedBehindCredit`
  fires the snoop unit's hold assertion, and the SF and tracker unit
  testbenches fail, so they are left out of `make coverage`
  (`dv/coverage/README.rst`). The cause is not found. 59 cover points are
  never hit, each with its reason in `dv/coverage/holes.txt`.
- `.ci/run` took 29 minutes with other work on the machine, near the aim of
  about half an hour. `make coverage` alone takes about 20 minutes of it,
  most of that the Verilator build of the top.
- The read bandwidth target is missed on one of five seeds: 84.9% on seed
  2 against 85% (`make bandwidth-seeds`). The other seeds give 85.1% to
  85.4%. The registered drain room of the memory requester added 0.7 cycles
  between the first SN-F beat and the last CompData beat.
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
- The README's earlier known issue that a far atomic whose snoop response
  and dirty-data write both carry errors logs one event was not reproduced:
  `test_atomics.FarAtomicSnoopAndWriteErrors` passes singly and with eight at
  once. No fix was made for it.
- kh_mem's request-hold assertion fired once in an early random run and has
  not been reproduced since, over about 50 runs of each random module and 30
  varied seeds.
- `ERR_COUNT` saturation is not reached in simulation. Counter wrap is
  tested only by preloading a counter in the register unit testbench.
- The reference model cannot see when a lookup happens, so for a node whose
  SYSCOREQ falls it accepts a snoop or no snoop for any request sent up to
  the cycle of the fall, a window slightly wider than the specification's.
- The protocol models leave out the speculative reads of plain reads,
  correctable errors, node and clear sweeps, forwarding snoops, exclusives
  and the two admission lanes, and the way-shutdown run has no injected
  error (`doc/protocol_model.rst`).
- kh_hnf.sv, kh_sf_bank.sv (about 725 lines of logic), kh_link.sv,
  kh_pocq_entry.sv and kh_admit.sv are past the house limit of about 600
  lines of logic per file.
- Tests of the full build assume 64 tracker entries, and the bandwidth target
  cannot be met by the reduced build's 16 entries. Only `test_reduced` and
  `test_regs_reduced` run on the reduced build in CI.
