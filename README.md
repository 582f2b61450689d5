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
  abort.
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
  background sweeps for node clean-up and way changes.
- Snoop multicast to the presence vector, response collection, and direct
  cache transfer: a read that finds a single U owner is forwarded by
  SnpOnceFwd, SnpNotSharedDirtyFwd or SnpUniqueFwd, and the owner's data
  passes to the requester without buffering (`test_dct`).
- Speculative ReadNoSnp at allocation, direct memory transfer, and WriteNoSnp
  with DBID handling on both SN-F ports. SN-F read data is never held back
  by a requester that withholds its DAT credits, because its beats are
  parked per slot (`test_slow_consumer`).
- 32 line buffers with byte masks, merge priority (requester over snoop
  over memory data), poison per 64 bits, and three buffers per atomic so
  that InitialData, TxnData and NewData stay apart.
- Near and far AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare in
  both byte orders, executed by a four-stage atomic ALU or forwarded to the
  SN-F by region (`test_atomics`, `make test-amo`).
- An exclusive monitor for each of the 64 RN-F logical processors, and
  ordered write streams and ReadReceipt for the RN-I ports
  (`test_exclusive`).
- Coherency connect and disconnect with a snoop drain and a clean-up sweep,
  snoop-filter way shutdown from 16 to 8 to 4 ways and back, forced or
  driven by occupancy, with macro retention or off states, and the
  Q-Channel (`test_power_disconnect`, `test_power_ways`,
  `test_power_qchannel`).
- The APB register block with the configuration fields, live status, a
  first-error log with a saturating count per error kind in which no error
  is lost, event counters and the interrupt (`test_regs`, `test_errlog`,
  `test_counters`).
- Clock gates per tracker entry, victim context, line buffer and pipeline,
  each driven by its clock enable, with assertions that no gated register
  changes while its enable is low. `make mutants` shows that dropping a term
  of each unit's enable is caught by those assertions
  (`dv/mutants/gating.tsv`).

## Measured results

Each figure below was measured by the named test, which `make test` runs,
or by the named make target. The targets are those of the requirements and
apply to the full build.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Read bandwidth, all RN-F random ReadShared to uncached lines, SN-F latency 40 | at least 85% of the two ports | 85.7% | `test_bandwidth.ReadBandwidth` |
| SF miss to ReadNoSnp at the SN-F port, unloaded | within 6 cycles | 4 cycles | `test_latency.LatencySfMiss` |
| Single-owner hit to its forwarding snoop at the RN-F port, unloaded | within 8 cycles | 7 cycles | `test_latency.LatencySingleOwnerHit` |
| SF macro enables per request, mixed trace at quarter load, 16 ways | at most 4.5 | 3.08 | `test_sf_activity.SfActivity16Ways` |
| SF macro enables per request, mixed trace at quarter load, 4 ways held from reset | at most 1.3 | 1.14 | `test_sf_activity.SfActivity4Ways` |
| SF macro enables per request, mixed trace at quarter load, after a forced shrink from 16 to 4 ways through `SF_WAY_CTRL` | at most 1.3 | 1.14 | `test_power_ways.ActivityAfterShrink` |
| Tracker, buffer and pipeline clock enables low after the last completion | within 32 cycles | met in every test | checked at the end of every test |
| Worst setup slack at 360 MHz (2.78 ns), ASAP7 slow corner, after synthesis | no negative slack | -375 ps, 10,685 failing endpoints (missed, see known issues) | `make synth` |

The single-owner hit is measured on the forwarding snoop. The first 4-way
figure is taken with the way count held at 4 from reset through the
configuration net, the second after the power manager has shrunk the
snoop filter during the test.

## Running

The test command, used by CI, is

```
make lint test elab mutants
```

`make lint` runs Verilator (`-Wall`) and slang on both builds, `make test`
runs the unit testbenches under `dv/unit` (snoop filter, tracker, memory
requester with the line buffers, atomic unit, exclusive monitor, power
manager, register block) and every top-level module under `dv/tests`, `make elab` checks
the elaborated design for latches, loops and undriven or multiply driven
nets, and `make mutants` runs the deliberate test bugs of
`dv/mutants/mutants.tsv` against their tests and the clock-enable faults of
`dv/mutants/gating.tsv` against their hold assertions. `make test TESTS=test_flows`
runs one module, and `SEED=N` moves every test to other random stimulus.
`make model` runs the two protocol models, outside CI, and
`dv/scripts/seed_sweep.sh` runs the random modules over many seeds.
`make synth` synthesizes the full build onto ASAP7 at the slow corner and
prints the worst setup slack and the ten worst paths, and `make synth
CFG=reduced` does the same for the reduced build. It fails while the slack
is negative.

On a clean clone with eight cores, `.ci/run` (the packages, then the four
targets above) took 11 minutes.

The tools needed are Verilator, slang, Yosys with eqy, the team's simulator
and synthesis tools (see `tools/README.rst`), and the Python packages of
`dv/requirements.txt`, which `.ci/run` installs in a private environment.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file list `kh_hnf.f` |
| `dv/` | cocotb and pyuvm testbench, reference model, tests, unit testbenches, mutants |
| `model/` | Murphi models of the protocol and of the snoop-filter pipeline |
| `doc/` | Interface specification, microarchitecture, design review, protocol models |
| `sw/` | Register header |
| `syn/` | Synthesis constraints and settings, simulation models of the RAM macros |
| `tools/` | Commands of the team's tools |

## Not yet built

These parts are specified in `doc/interface.rst` and not built.

- Requester isolation of data sent from line buffers (interface section
  14). Line-buffer data leaves in the order it was sent, so a requester that
  withholds its DAT credits delays line-buffer data for every other
  requester until the credits return. Memory data sent directly and
  forwarded data are not affected. Isolation needs a send queue per RN port
  in the line buffers and a send grant in the tracker that passes over
  requesters without room at the link, which have not been built.
- Layout (`make pnr`), equivalence of a synthesized or routed netlist,
  simulation of the netlist, line and branch coverage and formal proofs.

## Known issues

Each line gives the issue and its reason or the figure measured. Failing
tests would be listed in `dv/known_failures.txt`, so that CI reports them
without failing, and none is listed.

- The clock is missed after synthesis (`make synth`): the full build's
  worst setup slack is -375 ps with 10,685 failing endpoints, and the
  reduced build's -169 ps with 3,048. The worst paths run from the
  snoop-filter result through the tracker's direct snoop path into the
  snoop unit, the line buffers (70 of their clock-gate enables among them)
  and the tracker, from admission into the links, inside the memory
  requester and from the tracker into it. Registering the lookup result
  costs every Evict a cycle, about 1.4% of read bandwidth against a margin
  of 0.7%. The figures come from the synthesized netlist before any layout
  buffering and with ideal clocks, so the clock-gate enables lose the
  insertion delay of their gates' clock trees later. Unchanged paths moved
  by up to about 150 ps between builds (microarchitecture section 13).
- One clock gate serves the receive side of every link, so it is open
  whenever any port receives a flit, and the line-buffer and snoop-filter
  victim-buffer bookkeeping, the tracker's shared logic, the power manager
  and the register block stay on the free-running clock (microarchitecture
  section 10).
- `make elab` prints one warning (SV-258) for each register that feeds a
  clock-gate enable, because the check keeps the gate wrapper as a black
  box (`tools/README.rst`). The check passes.
- The read bandwidth margin is small: 85.7% against 85%, on seed 1 only.
- A credited resend may wait at the head of its REQ ingress queue until an
  entry's CompAck arrives, which also holds the port's later requests, high
  class included. No bound is asserted, because the wait is the requesters'
  CompAck delay (design review R2).
- Direct cache transfer is chosen only when the snoop leaves directly with
  the lookup result and the requester has room for a line in its forward
  FIFO. Other single-owner reads use the non-forwarding snoop. CompData from
  an RN-F that no forward asked for is passed to its target without being
  logged as stray, and a forward whose beats never arrive holds its FIFO
  room until reset.
- Open findings of the review of forwarding, exclusives and power
  (`doc/design_review.rst` section 4): a lookup decided in the cycle a node's
  SYSCOREQ is first seen low drops that node's promised snoop (P1), and a
  forwarded ordered ReadOnce can reach an RN-I short of RSP credits before
  its ReadReceipt (D1). That review was made after the RTL was written. P2
  (a Q-Channel accept while a way change or clean-up sweep starts) is fixed.
- kh_mem's request-hold assertion fired once in an early random run and has
  not been reproduced. Until now `SEED` did not change the random modules'
  stimulus, so only `test_random_init` varied. 46 to 47 runs of each random
  module and 16 to 17 runs on a later build passed, and 30 seeds with varied
  stimulus on each module found one failure (a snoop-target mismatch with
  class seed 20004), which passes on the current design and is kept as
  `test_random.BackpressureEveryChannelSeed20004`.
- A back-invalidation's snoop list is fixed when its victim is evicted, so a
  node that reconnects before the snoop leaves receives an extra
  SnpCleanInvalid, which it answers with I.
- The snoop-filter occupancy is counted from the stored presence bits, so it
  can drift after an uncorrectable entry, and it lags by one cycle.
- A far atomic whose snoop response and dirty-data write both carry errors
  logs one `EVT_ERR_SN_RESP`.
- `ERR_COUNT` saturation is not reached in simulation. Counter wrap is
  tested only by preloading a counter in the register unit testbench.
- The protocol models leave out the speculative reads of plain reads,
  correctable errors, node and clear sweeps, forwarding snoops, exclusives
  and the two admission lanes, and the way-shutdown run has no injected
  error (`doc/protocol_model.rst`). The message model with near atomics
  ran in 139 s to 263 s of its 300 s limit on a loaded host.
- kh_hnf.sv holds 732 lines of logic, nearly all of it the instances of the
  units and the nets between them, past the house limit of about 600 lines
  of logic per file. kh_sf_bank.sv (648), kh_link.sv (650), kh_pocq_entry.sv
  (640) and kh_admit.sv (605) are just past it.
- Tests of the full build assume 64 tracker entries, and the bandwidth target
  cannot be met by the reduced build's 16 entries. Only `test_reduced` and
  `test_regs_reduced` run on the reduced build in CI.
- The mutant table holds 26 rows of the first draw and 19 rows drawn for
  the atomic unit, the register block, the power manager, the exclusive
  monitor, the snoop unit and the tracker. M10, M11, M14 and M28 left the
  table because the timing and bandwidth changes removed their lines, and
  M52 because its line, which handled two ordered writes of one stream on
  both admission lanes, could never be reached and was removed with an
  assertion that lane 1 carries no ordered write. M20, M24, M36, M37 and
  M48 extend a loop one step past an array and are proved equivalent to the
  design by eqy, a proof that `make mutants` repeats. M27 (when a replayed
  lookup is woken) and M45 (the reset value of the power manager's record
  of lost macro contents, overwritten by the first way change before it is
  read) are waived in `dv/mutants/waived.txt` with their reasons.
