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
- 32 line buffers with byte masks, merge priority (requester over
  passed-dirty snoop data over memory and clean snoop data, of which only
  the first two are written back), poison per 64 bits, and three buffers
  per atomic so that InitialData, TxnData and NewData stay apart.
- Requester isolation: requesters that withhold their DAT credits, however
  many, hold up neither SN-F read data, whose beats are parked per slot, nor
  line-buffer data sent to other requesters whose requests find room in
  their class. A flow that sends line-buffer data to its requester takes its
  buffers only with two of that requester's DAT credits held for the data,
  so no line buffer waits for a withholder, and the first flow that finds
  too few buffers free keeps those freed after it until it fits, while
  CopyBacks and back-invalidation writes then hold at most the four
  buffers of the reserve.
  A withholder's parked memory lines are dropped and read again when
  another request waits for a slot of their SN-F port, its decided reads go
  to the SN-F only with two DAT credits free, and it has at most one far
  atomic that returns data past its buffer grant (`test_slow_consumer`,
  `test_memory_isolation`, `test_buffer_waiter`, `test_isolation_probe`,
  `make test-mem`, `make test-pocq`, `make test-link`).
- Near and far AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare in
  both byte orders, executed by a three-stage atomic ALU or forwarded to the
  SN-F by region (`test_atomics`, `make test-amo`).
- An exclusive monitor for each of the 64 RN-F logical processors, and
  ordered write streams and ReadReceipt for the RN-I ports
  (`test_exclusive`).
- Coherency connect and disconnect with a snoop drain and a clean-up sweep,
  in which a node that a lookup counted is snooped and awaited even when its
  SYSCOREQ falls in that cycle, snoop-filter way shutdown from 16 to 8 to 4
  ways and back, forced or driven by occupancy, and the Q-Channel, whose
  `o_qactive` follows the wake inputs without a clock edge while the node
  is quiesced, so a controller that stops the clock is asked to restart it
  (`test_power_disconnect`, `test_power_ways`, `test_power_qchannel`).
- Macro retention and off states brought to the ports: `o_sf_macro_retain`
  and `o_sf_macro_off` give each SF macro's state, for the chip's retention
  control and power switches, and a macro is accessed no earlier than 64
  cycles after it is powered up (interface section 9.2,
  `test_power_ways.MacroPowerPorts`). The macros themselves have no power
  pins, so the switching is the chip's (see known issues).
- The APB register block with the configuration fields, live status, a
  first-error log with a saturating count per error kind in which no error
  is lost, event counters and the interrupt (`test_regs`, `test_errlog`,
  `test_counters`).
- Clock gates per tracker entry, victim context, line buffer, receive
  channel, data receive buffer entry, transmit link, data merge FIFO and
  pipeline, and for the shared logic of the tracker, the line buffers, the
  snoop filter, the register block and the memory requester, each driven
  by its clock enable from flops or a few gates, with assertions that no
  gated register changes while its enable is low. A tracker entry's enable
  comes from its own registers, requests and registered events alone, and
  the data receive buffers write each flit once.
- Every RAM macro takes its clock through gates of its own: one per
  256-row block of an SF macro, opened by a registered superset of the
  block's access and closed while the macro is in retention or off, and a
  read and a write gate on each register-file RAM. The flop arrays of the
  simulation build are clocked the same way. The register block's APB,
  status, event-sample, count and error registers, the memory requester's
  request and room registers and the line buffers' send registers are
  gated too, so only the power manager, which decides when the gates open,
  and the SF read-block registers stay on the free-running clock
  (microarchitecture section 10). The gate wrapper holds every gate open
  during reset. `make mutants` shows that dropping a term of each kind of
  gate's enable is caught by those assertions (`dv/mutants/gating.tsv`).

## Measured results

Each figure below was measured by the named test, which `make test` runs,
or by the named make target, on the RTL of release 1.5, where no other
RTL is named. The targets are those of the requirements and apply to the
full build.

| Target | Requirement | Measured | Test or target |
|---|---|---|---|
| Read bandwidth, all RN-F random ReadShared to uncached lines, SN-F latency 40 | at least 85% of the two ports | lowest 86.4% on seeds 1 to 10 (86.6, 87.0, 87.0, 87.1, 87.0, 86.9, 87.0, 86.9, 86.4 and 87.0%); 87.2% on seed 1 on release 1.4 | `test_bandwidth.ReadBandwidth`, `make bandwidth-seeds` |
| SF miss to ReadNoSnp at the SN-F port, unloaded | within 6 cycles | 4 cycles | `test_latency.LatencySfMiss` |
| Single-owner hit to its forwarding snoop at the RN-F port, unloaded | within 8 cycles | 8 cycles | `test_latency.LatencySingleOwnerHit` |
| SF macro enables per request, mixed trace at quarter load, 16 ways | at most 4.5 | 3.08 | `test_sf_activity.SfActivity16Ways` |
| SF macro enables per request, mixed trace at quarter load, 4 ways held from reset | at most 1.3 | 1.14 | `test_sf_activity.SfActivity4Ways` |
| SF macro enables per request, mixed trace at quarter load, after a forced shrink from 16 to 4 ways through `SF_WAY_CTRL` | at most 1.3 | 1.14 | `test_power_ways.ActivityAfterShrink` |
| Tracker, buffer and pipeline clock enables low after the last completion | within 32 cycles | met in every test | checked at the end of every test |
| Worst setup slack at 360 MHz (2.78 ns), ASAP7 slow corner, after synthesis, full build | no negative slack | met: +32.2 ps, no failing endpoint | `make synth` |
| The same, reduced build | no negative slack | missed: -46.8 ps, 13 failing endpoints, 9 from the tracker's line-buffer allocation into the line buffers' map and 4 inside one SF bank (see known issues) | `make synth CFG=reduced` |
| Layout of the reduced build, block by block, at 360 MHz, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | 13 of 13 blocks pass, the 4 blocks that this release touches laid out on its final RTL (table below) | `make pnr` |
| Routed netlists equal to their RTL | proved | 13 of 13 proved | `make pnr-equiv` (run by `make pnr`) |
| Synthesized reduced netlist runs a top-level test | passes | `test_smoke` passes | `make netlist-sim` |
| Synthesized reduced netlist out of reset from an unknown start | every control output known | passes | `make netlist-xcheck` |
| Line and branch coverage of the RTL (Verilator's line and branch points) | at least 90% each | 99.8% of lines (2,273 of 2,277 points), 98.2% of branches (1,401 of 1,426), under Verilator with every test and unit testbench passing; 344 of 388 cover points hit, every hole ruled out by the specification with its reason | `make coverage` |
| Formal properties | proved at small sizes | 65 of 65, of which 7 bounded (depth 7 to 12) in the CAM, snoop-unit and line-buffer proofs | `make formal` |
| Mutants (deliberate test bugs) | none surviving, at most two waived | 120 rows: 112 killed and 8 proved equivalent in the CI run of this release, none surviving or waived; 62 of 63 clock-enable faults caught by their hold assertions and one waived (G66, a term that another term of its enable always covers, `dv/mutants/gating_waived.txt`) | `make mutants` |

The single-owner hit is measured on the forwarding snoop and meets its
limit with no margin. The first 4-way figure is taken with the way count
held at 4 from reset through the configuration net, the second after the
power manager has shrunk the snoop filter during the test.

The requirements set no figure for the power per request. The figures
below were measured by `make power` on the reduced netlist and by the
named tests on the full build, for the five previous releases and this one
(microarchitecture section 13.6).

| Figure | Release 1.0 | Release 1.1 | Release 1.2 | Release 1.3 | Release 1.4 | Release 1.5 | Test or target |
|---|---|---|---|---|---|---|---|
| Idle power, links up, no traffic | 30.14 mW | 30.23 mW | 6.48 mW | 6.46 mW | 6.54 mW | 6.46 mW | `make power` |
| The same, macros | | 23.22 mW | 0.00 mW | 0.00 mW | 0.00 mW | 0.00 mW | `make power` |
| The same, registers | | 0.54 mW | 0.06 mW | 0.06 mW | 0.06 mW | 0.06 mW | `make power` |
| The same, clock gates | | 0.03 mW | 0.03 mW | 0.03 mW | 0.03 mW | 0.03 mW | `make power` |
| The same, other cells | | 1.82 mW | 1.77 mW | 1.74 mW | 1.79 mW | 1.71 mW | `make power` |
| The same, leakage | | 4.63 mW | 4.62 mW | 4.63 mW | 4.66 mW | 4.66 mW | `make power` |
| Energy per request, mixed trace at quarter load | 320.2 pJ | 164.1 pJ | 105.9 pJ | 106.3 pJ | 115.2 pJ | 115.7 pJ | `make power` |
| The same, macros | | 75.2 pJ | 13.7 pJ | 13.7 pJ | 13.7 pJ | 13.7 pJ | `make power` |
| The same, registers | 174.6 pJ | 61.9 pJ | 63.4 pJ | 64.0 pJ | 70.9 pJ | 71.1 pJ | `make power` |
| Tracker entry clock-enable cycles per allocated request (`CNT_CG_TRK` per `CNT_REQ`), mixed trace at quarter load | 7.39 | 7.63 | 7.63 | 7.65 | 7.65 | 7.65 | `test_sf_activity.SfActivity16Ways` |
| The same, read bandwidth run | 5.34 | 6.65 | 6.65 | 6.65 | 6.65 | 6.76 | `test_bandwidth.ReadBandwidth` |
| Clock gates, full and reduced build | 176, 128 | 285, 237 | 346, 282 | 346, 282 | 346, 282 | 347, 283 | `make area` |
| Register bits on the free-running clock, full and reduced build | 1,688 and 1,609 | 1,618 and 1,542 | 90 and 74 | 98 and 82 | 98 and 82 | 98 and 82 | `make area` |

The split of release 1.0 was not measured, and its register figure
includes the registers' leakage. In this release the macros draw no idle
power beyond their leakage, because their clocks stop, and the register
bits left on the free-running clock are the power manager's 82 (74 in
release 1.2, before its macro wake counter and the synchronizer's mask),
which decide when the gates open, and in the full build the 16 read-block
registers of the SF macros. The energy per request of this release is
0.5 pJ above that of release 1.4, and the one clock gate added in each
build is that of the far-atomic flags. In the read bandwidth run the
tracker entries' enables are high for 0.11 more cycles per request than on
release 1.4.

The layout figures below were measured by `make pnr`. The four blocks
whose RTL changed in this release (pocq, mem, sf_bank and regs) were laid
out again on the final RTL of this release, beside their cells of the last
layout. The other nine keep the figures of the release whose RTL they have.
No ECO or metal change was made, so no such script is kept. Cells
are those of the laid-out block with its clock tree and buffers, without
fill and tap cells, slacks are in ps, and the time is that of the layout of
one block on two threads, with other work on the machine. The blocks are
listed in microarchitecture section 13.4.

| Block | RTL | Cells, last layout | Cells | Area (um2) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Time (s) | Equivalence |
|---|---|---|---|---|---|---|---|
| admit | 1.4 | 14,644 | 14,591 | 1,695 | 38% | 69.5 | 36.5 | 554.6 | 20.1 | 0 | 71 | proved |
| pocq | 1.5 | 60,432 | 64,544 | 7,628 | 40% | 144.7 | 33.2 | 588.5 | 19.8 | 0 | 378 | proved |
| excl | 1.4 | 14,446 | 14,421 | 1,852 | 42% | 726.4 | 79.6 | 881.9 | 25.0 | 0 | 95 | proved |
| snp | 1.2 | | 19,310 | 2,405 | 41% | 644.7 | 39.9 | 842.9 | 19.0 | 0 | 545 | proved |
| mem | 1.5 | 69,893 | 71,028 | 10,422 | 44% | 159.7 | 35.7 | 596.7 | 17.8 | 0 | 394 | proved |
| dbuf | 1.4 | 63,606 | 64,093 | 8,752 | 9% | 142.5 | 61.7 | 583.5 | 15.3 | 0 | 311 | proved |
| amo | 1.1 | | 15,098 | 2,073 | 43% | 832.7 | 36.3 | 923.6 | 18.7 | 0 | 1,398 | proved |
| pwr | 1.3 | 763 | 827 | 90 | 48% | 734.6 | 53.1 | 888.1 | 19.6 | 0 | 32 | proved |
| regs | 1.5 | 14,656 | 14,665 | 1,885 | 47% | 1,089.7 | 32.6 | 1,397.0 | 19.1 | 0 | 139 | proved |
| sf_bank | 1.5 | 23,384 | 23,337 | 9,172 | 37% | 121.3 | 46.1 | 583.8 | 19.4 | 0 | 209 | proved |
| sf_vb | 1.1 | | 7,707 | 975 | 39% | 224.7 | 52.8 | 633.4 | 20.2 | 0 | 237 | proved |
| link_dat_merge | 1.4 | 55,021 | 54,723 | 6,271 | 31% | 214.8 | 60.1 | 612.4 | 20.0 | 0 | 122 | proved |
| link_rx_dat | 1.4 | 7,557 | 7,832 | 959 | 48% | 861.9 | 50.4 | 939.2 | 17.2 | 0 | 91 | proved |

The clock tree builds one tree from the clock port through every gate, and
the macro clock pins are sinks of it behind their gates. It places them 130
to 290 ps ahead of the registers at the WC corner in the blocks of earlier
releases, 136 to 206 ps in the sf_bank block and in the first layout of the
mem block of this release, and 145 to 177 ps in the last layout of mem, and
every path into and out of a macro still meets setup and hold
(microarchitecture section 13.4).

Every net of every block is routed. In the pwr block the Q-Channel
synchronizer's two stages lie 1.46 um apart on one clock net with nothing
between them, and the wake path to `o_qactive` meets setup with 734.6 ps
at WC. The netlist checks ran on the reduced
netlist of `make synth CFG=reduced` above, with the cell and macro models
and without delays.

The random modules (`test_random`, `test_random_seeds`,
`test_random_init`) ran over many seeds by `dv/scripts/seed_sweep.sh`, as
counted below. The first RTL is that of release 1.1 with the link receive
channel's order check written once, a simulation-only change. A run that
reached the sweep's time limit while the machine was loaded is counted as
not passed, and named below the table with the result of its run alone.

| RTL | Simulator | Seeds | Runs | Passed |
|---|---|---|---|---|
| Release 1.1 | the simulator | 1 to 100 | 300 | 299 |
| Release 1.1 | Verilator | 1 to 60 | 180 | 178 |
| Release 1.2 | the simulator | 1 to 10 | 30 | 30 |
| Release 1.2 | Verilator | 1 to 10 | 30 | 30 |
| Release 1.3 | the simulator | 2 to 5 | 12 | 12 |
| Release 1.4 | the simulator | 2 to 6 | 15 | 15 |
| Release 1.5 | the simulator | 2 to 6 | 15 | 15 |

On release 1.1, `test_random` on seed 1 under the simulator and
`test_random` and `test_random_seeds` on seed 35 under Verilator reached
the limit of 20 minutes under load, and passed when run again alone. The
Verilator counts are those after two testbench faults were fixed, which
had failed `test_random` on seeds 14 and 17 (the reference model's
handling of a ReadOnce without CompAck whose last beat was held by the
requester's DAT credits, and the idle check's window against an
AtomicStore's last SN-F Comp). Both seeds pass under both simulators
since. Seeds 25
to 100 under the simulator and 41 to 60 under Verilator ran with every
run passing. Before release 1.1, seeds 50 to 80 ran under the simulator
(93 runs, 92 passed) and seeds 50 to 69 under Verilator (60 runs, 57
passed). Their failures were a line-buffer fault, kept as the seed pair
`test_random.BackpressureEveryChannelSeed77004` and `...Seed97004`, and
assertions judged before the first reset edge under Verilator's random
start, and both are fixed (CHANGELOG).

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
section 12.1, `dv/formal/results.rst`). `make mutants` runs the
clock-enable faults of `dv/mutants/gating.tsv` against their hold
assertions, then the deliberate test bugs of `dv/mutants/mutants.tsv`
against their tests or proofs, and ends with the table's counts. Each
mutant row is applied at its recorded present line, so a shallow clone
runs every row (`dv/README.rst` section 5.1). `.ci/run` installs the Python
packages, fetches the history of a shallow clone where its origin can be
reached, and runs the test command.

`make test TESTS=test_flows` runs one module, and `SEED=N` moves every test
to other random stimulus. `make bandwidth-seeds` runs the read bandwidth on
seeds 1 to 10. `make model` runs the two protocol models, outside CI, and
`dv/scripts/seed_sweep.sh` runs the random modules over many seeds, under
the simulator or, with `-v`, under Verilator. `make
synth` synthesizes the full build onto ASAP7 at the slow corner and prints
the worst setup slack and the failing paths grouped by unit, `make synth
CFG=reduced` does the same for the reduced build, and both fail while the
slack is negative. `make area` prints cells, registers, area, clock gates
and free-clock register bits per unit of the last synthesis, and `make
power` estimates the idle power and the energy per request of the reduced
netlist from port dumps of two simulations, and splits both into macros,
registers, clock gates, other cells and leakage. `make pnr` lays out the reduced build block by block
(the whole reduced build is past 500,000 cells, so each unit is laid out
alone, the snoop filter as one bank and its victim buffer, and the link's
data merge at two of its twelve ports), `make pnr-equiv` proves each routed
block equal to its RTL, and `make netlist-sim` and `make netlist-xcheck`
run a top-level test and the reset check on the synthesized netlist.

On a shallow clone of the final RTL of this release (one commit, no origin
to fetch from) with eight cores and an empty HOME, `.ci/run` passed in 23
minutes. Lint, elaboration, 280 top-level tests (besides the 2 listed as
known failures), every unit testbench, 65 of 65 proofs, the coverage figures
above, 63 gating rows (62 caught, 1 waived) and 120 mutant rows (112 killed,
8 proved equivalent) passed.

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
tests are listed in `dv/known_failures.txt`, so that CI reports them
without failing. Two are listed, both in `test_far_atomic_stream`.

- A withholding requester's flows keep their tracker entries while they
  wait for its DAT credits, so its requests can fill the low class, and
  other low-class requests are then retried until it returns its credits
  (interface section 6.1). The high class keeps its reserved entries.
- An RN port must grant at least two DAT credits (interface section 4.1).
  On a port that grants only two, line-buffer data and memory data take
  turns at the credits, and the mix of snooped reads, atomics and memory
  reads of `test_slow_consumer.TwoDatCreditsRni` takes 303 cycles, where
  release 1.3 took 128.
- A withholding requester's parked memory lines are dropped and read again
  when another request waits for a slot, so the SN-F sees extra reads: 28
  in `test_memory_isolation.WithheldSpeculativeReads`. A requester that is
  slow rather than withholding, with no room for a line for 16 cycles while
  a request waits, has its lines read again too.
- A requester's line whose first beat has left cannot be reclaimed, so each
  withholding requester can keep one read slot per SN-F port, besides the
  slot of one far atomic that returns data.
- The far atomics of one requester that return data take their line
  buffers one at a time, each after the flow before it has sent its
  CompData, so their snoops and TxnData no longer overlap. A stream of 32
  far AtomicLoads from one requester takes 36 cycles per atomic against an
  unloaded latency of 34, because the next one's DBIDResp comes 6 cycles
  after the last CompData beat of the one before
  (`test_far_atomic_stream.StreamRnf` and `StreamRni`, listed as failing
  their bound of one unloaded latency per atomic). Two requesters' streams
  overlap and each keeps 36 cycles per atomic (`StreamRnfAndRni`).
- The tracker's atomic write mask (`amo_pick_r`) and kh_mem's atomic busy
  flag stay as a backstop behind the buffer rule, which keeps them from
  ever holding a write back (microarchitecture section 5.1), so no test
  reaches their effect. The far-atomic terms of the direct path's clock
  enable are covered by other terms in the whole design, so its hold
  assertion for them fails only in the unit's formal harness.
- While a flow waits for line buffers, CopyBacks and back-invalidation
  writes reach four buffers only by grants in consecutive cycles, and
  otherwise keep to three, because the room flag reads the grants of the
  cycle before.
- The reference model accepts either order of a back-invalidation and a
  ReadOnce whose last CompData beat is still queued at its port (interface
  sections 5.5 and 8), for ReadOnce only. Another request without CompAck
  that releases with its completion queued would be checked in one order.

- Synthesis misses the clock in the reduced build by 46.8 ps at 13
  endpoints (`make synth CFG=reduced`), 9 of them on the tracker's
  line-buffer allocation into the line buffers' map and 4 inside one SF
  bank. The full build meets it with 32.2 ps to spare (`make synth`).
  Synthesis moves paths that a change did not touch by
  100 to 300 ps from one build to the next (microarchitecture section
  13.2), and the same allocation path missed by 138.5 ps in the full build
  of earlier RTL of this release. A third attempt took the tracker's
  far-atomic block flag and the SF bank's occupancy flag a cycle ahead.
  The reduced build then met the clock with 72.4 ps to spare, but the full
  build missed it by 76.0 ps at 109 endpoints on paths the change did not
  touch (SF result into the tracker's CAM, tracker state into the error
  log), so that change is not in this release. Every laid-out block meets
  the clock at both corners.
- The clock-gate enable margin of 180 ps was measured on one block (the
  atomic unit). It stays in force after clock tree synthesis, where the
  real lead is also timed, so the layout's enables are pessimistic by about
  that much.
- The tracker and the memory requester are laid out whole although they
  synthesize to more than 40,000 cells at the reduced sizes, past which the
  requirements allow smaller units.
- The power figures of `make power` come from 320 cycles of the reduced
  netlist with 75 requests, from port activity alone and without a clock
  tree, so they are rough. Of the idle figure of 6.46 mW, 4.63 mW is
  leakage, 3.61 mW of it the macros' (`make power`, microarchitecture
  section 13.6.1).
  Synthesis reads fewer clocks of a dump than the full build needs to start,
  so the full build is not measured, and its estimate has no split by unit.
- Synthesis clock-gate insertion on enable registers was tried on the
  reduced build and is not used. It took the energy per request from 320.2
  to 140.8 pJ on the release RTL, but the inserted gates' enables missed the
  clock by up to 288.6 ps, because the 180 ps gate lead cannot be applied to
  gates that the constraints do not yet see, and the reset's false path had
  to be removed for it to find any enable.
- The netlist run does not observe clock enables, SF macro enables or error
  events, because the netlist keeps no internal names.
- The CAM, snoop-unit and line-buffer release proofs are bounded (depth 7,
  8 and 7), and so is the line buffers' credit proof (depth 12). The snoop unit's report bound, kh_mem's slots, admission's
  credit counts, the SF lookup bound and the clock-gate hold of the
  data-path units are not proved (microarchitecture section 12.1). The
  tracker entry and victim clock-gate proofs assume that every grant comes
  with its request, which `a_cg_gnt_open` checks in every test.
- Verilator 5.052 reads the past value of a net declared inside a generate
  loop from the loop's first copy, and applies two nonblocking assignments
  made to one variable in one time step by a task that waits on a clock in
  source order. The design and testbenches avoid both, and `make coverage`
  fails on a property that samples a loop-local net late
  (`dv/coverage/README.rst`). Nothing checks the second pattern. Under
  Verilator, an implication that is checked in the same cycle at the first
  reset edge may or may not be evaluated there, because the testbench turns
  the assertions on at that edge. Cover points never hit are listed with
  their reasons in `dv/coverage/holes.txt`.
- The random modules ran on seeds 1 to 100 under the simulator and 1 to
  60 under Verilator on the RTL of release 1.1, on 10 seeds each on the RTL
  of release 1.2, on seeds 2 to 5 under the simulator on that of release
  1.3, and on seeds 2 to 6 under the simulator beside the fixed seed of
  `make test` and `make coverage` on the RTL of releases 1.4 and 1.5
  (section Measured results), not the 200 seeds that were planned, for
  machine time.
- An AtomicStore's speculative read is dropped and read again when the
  flow's decision to keep its data reaches the SN-F port in the cycle of
  the first data beat, because a beat is decided from the registered
  decision only (microarchitecture section 8). The data is right, and the
  flow takes about 14 cycles and one SN-F read more. It was seen in
  `test_random.SameLineCollisions` on sweep seed 17.
- `.ci/run` took 23 minutes on eight cores with no other work, within the
  aim of about half an hour, but 48 minutes on another machine where the
  proofs ran about three times slower, past the aim. `make coverage` takes
  most of it, mainly the Verilator build of the top. The longest proofs name
  time limits of their own for such machines (microarchitecture section
  12.1).
- A victim context reports a back-invalidation's snoop and write errors as
  two events of count one rather than one merged event. The counts are
  right.
- `test_error_meetings` sweeps a corrected SF error against the other
  sources, but not an uncorrectable one, because repeated uncorrectable
  errors fill a bank's damaged-set table.
- A credited resend may wait at the head of its REQ ingress queue until an
  entry's CompAck arrives, which also holds the port's later requests, high
  class included. No bound is asserted, because the wait is the requesters'
  CompAck delay (design review R2).
- Direct cache transfer is chosen only at the lookup result, while the
  requester has room for a line in its forward FIFO. Other single-owner
  reads use the non-forwarding snoop.
- A back-invalidation's snoop list is fixed when its victim is evicted, so a
  node that reconnects before the snoop leaves receives an extra
  SnpCleanInvalid, which it answers with I.
- After an uncorrectable entry whose presence bits read wrong, the SF
  occupancy is off by one per such entry until the next node clean-up sweep
  recounts it, and the count lags by two cycles (interface section 9.2).
- `ERR_COUNT` saturation is not reached in simulation. Counter wrap is
  tested only by preloading a counter in the register unit testbench.
- The reference model cannot see when a lookup happens, so for a node whose
  SYSCOREQ falls it accepts a snoop or no snoop for any request sent up to
  the cycle of the fall, a window slightly wider than the specification's.
- The protocol models leave out the speculative reads of plain reads,
  correctable errors, node and clear sweeps, forwarding snoops, exclusives
  and the two admission lanes, and the way-shutdown run has no injected
  error (`doc/protocol_model.rst`).
- The SF macros' retention and off states reach the ports
  (`o_sf_macro_retain`, `o_sf_macro_off`), and the chip must provide the
  retention control, the power switches and the isolation of each macro's
  outputs (interface section 9.2). The ASAP7 macros have no power or
  retention pin and the kit has no power-switch cell, so the layout builds
  no switched domain, and a parked macro in the layout keeps its contents
  and its leakage. The simulation model of an off macro loses its contents.
- A reset taken while a macro may be parked, power-up included, must be
  held low for 64 edges so that a macro being powered up is settled before
  the initialization sweep writes it (interface section 4.4). Nothing in
  the design checks the length. The testbench's own resets are shorter
  (five cycles at power-up, one edge in `test_reset`), and the simulation
  model has no wake time, so those runs do not show what a short reset does
  on the chip. `test_power_ways.MacroPowerPorts` holds the rule.
- The synchronizer's second stage is timed for hold with no clock
  uncertainty (`syn/kh_hnf.sdc`), because the two stages sit side by side
  on one clock net with nothing between them, which the layout report
  checks. Without that exception the bare wire between them misses hold by
  7.4 ps at the BC corner after synthesis. On the layout without the
  placement step, the report failed on the wire's missing dont-touch mark
  alone, because the placer had put the stages 0.81 um apart. The distance
  and the cell-between checks were shown on a netlist with a buffer
  inserted and the second stage moved.
- `o_qactive` follows the wake inputs without a clock edge while the node
  stops or is quiesced, so it can glitch when one wake input rises as
  another falls. A Q-Channel controller synchronizes it.
- No assertion bounds a tracker entry's lifetime, because none that legal
  input cannot break was found (the requesters' CompAck delay and the
  SN-F's latency are unbounded). Progress is checked by the testbench's
  cycle watchdog alone.
- A port takes at most one line-buffer allocation with held DAT credits
  every third cycle, because the link counts a reservation only from the
  cycle after it.
- The snoop unit takes a flow's `pass_dirty` also from a dataless snoop
  response, which section 7 does not allow, and the line buffers take it
  from each data beat. Such a response with `pass_dirty` set would make a
  WriteUniquePtl send WriteNoSnpFull with a partial `be`, and passed-dirty
  snoop data that arrives with a partial `be` is written the same way.
- No mutant or clock-enable fault row covers the forward slot's Fwded mark
  or the macro wake counter.
- The three-cycle spacing of one port's line-buffer reservations is checked
  in simulation alone (`a_send_spaced`, `a_take_on_room`). The tracker's
  proof checks consecutive cycles, and the line buffers' credit proof is
  bounded at depth 12 with three contexts allocating.
- `test_slow_consumer.FirstWaiterOneStream` makes an atomic wait behind
  about 17 held buffers only, so it shows that a requester's own writes no
  longer hold its atomic back rather than the first waiter's order, which
  `FirstWaiterFourStreams` shows. No
  forward was made in the mix of `TwoDatCreditsRnf`, so a forward to a
  requester with two credits is exercised but not asserted. The
  testbench decides that a memory read waits for a DAT credit when its
  requester has received no beat for 100 cycles
  (`dv/khtb/directed.py`).
- kh_hnf.sv, kh_sf_bank.sv, kh_link.sv, kh_pocq_entry.sv and kh_admit.sv
  are past the house limit of about 600 lines of logic per file, and
  kh_dbuf.sv, kh_mem_port.sv and kh_pocq.sv are at it.
- Tests of the full build assume 64 tracker entries, and the bandwidth target
  cannot be met by the reduced build's 16 entries. Only `test_reduced`,
  `test_regs_reduced` and `test_reduced_isolation` run on the reduced build
  in CI. The withheld reads of `test_reduced_isolation` have 16 tracker
  entries at most, fewer than a port's 32 SN-F slots, so the reclaim of a
  withholding requester's parked lines is not exercised in the reduced
  build.
- The gate of an SF macro block opens for any lookup waiting in its bank's
  queue, also one stalled behind the L3 write or the L2 hold, and the
  line-buffer RAM's read gate for any queued send or memory write, also one
  that waits for egress room, because the exact accesses are decided too
  late for the gate's lead. These gates therefore open in some cycles with
  no access.
- The clock tree leaves the macro clock pins 130 to 290 ps ahead of the
  registers at the WC corner (`make pnr`, microarchitecture section 13.4).
  Every block meets its margins, but a block with less slack into or out of
  its macros would lose that much.
- The gates of the memory requester's request and room registers and the
  register block's gates other than the register enable have no bit of
  `cg_en_pipe`, so the idle check at the end of every test does not see
  them. Their hold assertions run in every test, and the register unit
  testbench checks that its gates close when idle.
- The register block's error payload registers are neither reset nor
  loaded while their valid is low, so they stay unknown until their source's
  first error. They are read only with their valid set, and the reduced
  netlist leaves reset with every control output known
  (`make netlist-xcheck`).
- Synthesis warns that reads of `i_snp_pay` and `i_buf_pay` in
  kh_pocq_direct.sv and of `i_err_pay` in kh_pocq_err.sv can pass the end
  of their 80-bit vectors, where simulation and the netlist could differ.
  These reads are not bounded yet.
- No test follows an exclusive read whose data carries DERR or NDERR with
  an exclusive store, so the monitor that such a read sets is not checked.
  The RN-F model puts a snoop data error on both beats, so an error on one
  beat only is not tested, and the bench does not flag a back-invalidation
  snoop sent to a node that is draining.
