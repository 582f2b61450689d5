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
 | kh_link   credited channels, link activation, ingress FIFOs, egress merge   |
 +-----------------------------------------------------------------------------+
       | REQ          | CompAck, SnpResp      | data             ^ REQ   | RSP, DAT
       v              v                       v                  |       v
 +-----------+  +--------------------+  +-------------+   +-----------------+
 | kh_admit  |->| kh_pocq            |->| kh_dbuf     |<->| kh_mem          |
 | QoS,      |  | 64 entries, hazard |  | 32 line     |   | 2 x 32 slots,   |
 | retry,    |  | CAM, wait lists,   |  | buffers,    |   | speculative     |
 | PCrdGrant |  | flow engines,      |  | byte merge, |   | reads, DMT      |
 +-----------+  | victim contexts    |  | poison      |   +-----------------+
                +--------------------+  +-------------+
                   |            ^   |
                   v            |   v
        +---------------------+  +----------------------+
        | kh_sf               |  | kh_snp               |
        | 4 banks x 4 macros, |  | multicast snoops,    |
        | SECDED, pseudo-LRU, |  | response collection  |
        | 16-entry victim buf |  +----------------------+
        +---------------------+
```

## Features

The features below are built and tested at the top level.

- Credited REQ, RSP, SNP and DAT channels on every port, with the link
  activation and deactivation handshake, credit return, and reset as a link
  abort.
- Admission over twelve request ports in two lanes, two QoS classes, a cap
  on the low class, RetryAck and fair PCrdGrant, and NDERR completion of bad
  requests.
- A 64-entry tracker with a two-port hazard CAM, same-line wait lists in
  arrival order, and one flow engine per entry for ReadNoSnp, ReadOnce,
  ReadClean, ReadShared, ReadNotSharedDirty, ReadUnique, CleanUnique,
  MakeUnique, Evict, WriteBackFull, WriteCleanFull, WriteNoSnpFull and Ptl,
  WriteUniqueFull and Ptl, CleanShared, CleanInvalid and MakeInvalid.
- A 32,768-entry, 16-way inclusive snoop filter in four banks of four
  single-port macros, with a three-stage lookup pipeline, a bypass of pending
  row writes, SECDED per entry, a damaged-set table for uncorrectable
  errors, pseudo-LRU victims and a 16-entry victim buffer with
  back-invalidation and take-back.
- Snoop multicast to the presence vector and response collection, with dirty
  data written to memory or handed to the requester.
- Speculative ReadNoSnp at allocation, direct memory transfer to the
  requester, and WriteNoSnp with DBID handling on both SN-F ports. SN-F read
  data is never held back by a requester that withholds its DAT credits,
  because its beats are parked per slot (`test_slow_consumer`).
- 32 line buffers with byte masks, merge priority (requester over snoop
  over memory data) and poison per 64 bits.
- An exclusive monitor for each of the 64 RN-F logical processors, with
  EXOK on exclusive reads and passing stores, quiet failing CleanUnique and
  WriteNoSnp, and clearing by plain stores, atomics and disconnect
  (`test_exclusive`).
- Ordered write streams from the RN-I ports, which become visible and
  complete in issue order whatever order the SN-F answers in, and
  ReadReceipt for ordered reads (`test_exclusive`).
- Clock-enable outputs per tracker entry, per line buffer and per pipeline.

The APB register block holds the configuration fields, live status, a
first-error log with a saturating count per error kind in which no error is
lost, event counters for requests, retries, snoops, SF macro enables and
clock enables, and the interrupt. It is tested by its own unit testbench
(`make test-regs`) and by the top-level register, error-log and counter
tests.

## Measured results

Each figure below was measured by the named test, which `make test` runs,
or by the named make target. The targets are those of the requirements and
apply to the full build.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Read bandwidth, all RN-F random ReadShared to uncached lines, SN-F latency 40 | at least 85% of the two ports | 85.7% | `test_bandwidth.ReadBandwidth` |
| SF miss to ReadNoSnp at the SN-F port, unloaded | within 6 cycles | 4 cycles | `test_latency.LatencySfMiss` |
| Single-owner hit to its snoop at the RN-F port, unloaded | within 8 cycles | 7 cycles | `test_latency.LatencySingleOwnerHit` |
| SF macro enables per request, mixed trace at quarter load, 16 ways | at most 4.5 | 3.08 | `test_sf_activity.SfActivity16Ways` |
| SF macro enables per request, mixed trace at quarter load, 4 ways | at most 1.3 | 1.14 | `test_sf_activity.SfActivity4Ways` |
| Tracker, buffer and pipeline clock enables low after the last completion | within 32 cycles | met in every test | checked at the end of every test |
| Worst setup slack at 360 MHz (2.78 ns), ASAP7 slow corner, after synthesis | no negative slack | -389 ps, 14,000 failing endpoints (missed, see known issues) | `make synth` |

The 4-way figure is taken with the way count held at 4 from reset through
the configuration net.

## Running

The test command, used by CI, is

```
make lint test elab mutants
```

`make lint` runs Verilator (`-Wall`) and slang on both builds, `make test`
runs the snoop-filter, tracker, memory-requester and register unit
testbenches and every top-level module under `dv/tests`, `make elab` checks
the elaborated design for latches, loops and undriven or multiply driven
nets, and `make mutants` runs the deliberate test bugs of
`dv/mutants/mutants.tsv` against their tests. `make test TESTS=test_flows`
runs one module. `make model` runs the two protocol models, outside CI.
`make synth` synthesizes the full build onto ASAP7 at the slow corner and
prints the worst setup slack and the ten worst paths, and `make synth
CFG=reduced` does the same for the reduced build. It fails while the slack
is negative.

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

These features are specified in `doc/interface.rst` and not built. The ports
that belong to them are driven to the inactive values given there.

- Forwarding snoops (direct cache transfer). Snoop data passes through the
  home node.
- Clock-gate cells. The units drive their clock enables, which the testbench
  checks, but no clock is gated yet.
- Layout scripts (`make pnr`), equivalence of a routed netlist, line and
  branch coverage and formal proofs.

## Known issues

Each line gives the issue and its reason or the figure measured. Failing
tests listed here are also in `dv/known_failures.txt`, so CI reports them
without failing.

- `CNT_CG_PIPE` differs by a few counts from the testbench's own sum in
  `test_counters.CountersMatchTraffic` and `RetryCounted`. The testbench
  samples the pipeline enables, some of which follow the input ports
  combinationally, at the falling edge, while the counter samples them at
  the rising edge.
- The clock is missed after synthesis (`make synth`): the full build's
  worst setup slack is -389 ps with 14,000 failing endpoints, and the
  reduced build's -276 ps with 6,220. The worst paths run from the
  snoop-filter result through the tracker's direct snoop path into the
  tracker, snoop unit and line buffers, from the tracker into the memory
  requester, from admission into the links, and inside the line buffers.
  The figures come from the synthesized netlist before any layout
  buffering, and unchanged paths moved by up to about 150 ps between builds
  (microarchitecture section 13).
- Lookups of one snoop-filter bank are granted to the lowest tracker entry
  first. Under sustained traffic to one bank a high entry waited about 120
  cycles in `test_model_cases.VictimBufferFullTakeBack`. The specification
  does not order lookups across lines, but a high entry could be starved.
- Data sent from a line buffer leaves in the order it was sent, so a
  requester that withholds its DAT credits delays line-buffer data for every
  other requester until the credits return. Memory data sent directly is not
  affected.
- The random disconnect test fails on the testbench's reference model,
  which judges a flow's snoops with the set of connected RN-Fs at completion
  rather than when the snoops were sent (`dv/known_failures.txt`).
- No clock-gate cell is placed. The enables are derived and checked, but
  every register is clocked in every cycle.
- kh_mem's request-hold assertion fired once in an early random run and has
  not been reproduced since.
- The protocol models leave out the speculative reads of plain reads,
  correctable errors, node and clear sweeps and the two admission lanes,
  and the way-shutdown run has no injected error (`doc/protocol_model.rst`).
  The message model with near atomics ran in 263 s of its 300 s limit on a
  heavily loaded host.
- Four of the 30 mutants are not killed by a test. M20 and M24 extend a
  loop one step past an array and are proved equivalent to the design by
  eqy, a proof that `make mutants` repeats. M27 (when a replayed lookup is
  woken) and M28 (another loop one step past an array) are waived in
  `dv/mutants/waived.txt` with their reasons.
- Tests of the full build assume 64 tracker entries, and the bandwidth target
  cannot be met by the reduced build's 16 entries. Only `test_reduced` runs
  on the reduced build in CI.
