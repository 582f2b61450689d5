# Changelog

## 1.5

Release 1.5 ends two waits. A requester that withholds its DAT credits no
longer holds an SN-F port's read slots with its parked memory lines, and
CopyBacks no longer take the line buffers kept for the first flow that waits
for them. After synthesis the full build meets 360 MHz with 32.2 ps to
spare and the reduced build misses it by 46.8 ps. The four blocks that the release touches (pocq,
mem, sf_bank and regs) lay out at both corners with their equivalence
proved.

### Added

- Reclaim of parked memory lines. Once a requester's memory data has waited
  16 cycles in a row for its DAT credits, a whole line of that requester is
  dropped when another request waits for a slot of the same SN-F port. The
  slot is freed with `MEM_EVT_RD_DROPPED` and the flow reads the line again
  (interface section 6.1, microarchitecture section 8).
- The memory requester reports which requesters have a far atomic that
  returns data in its slots or registers (`o_amo_busy`).
- Tests `test_memory_isolation` (one and three withholding RN-Is, a
  withholding RN-F's speculative reads, far atomics beside a withholder) and
  `test_buffer_waiter` (a near AtomicLoad beside every RN-F writing back its
  lines, an endless CopyBack stream, and CopyBacks beside a waiting flow).
  Unit cases in the memory testbench (`whole_lines`, `starved_reclaim`,
  `amo_busy`) and the tracker testbench (`dmt_read_waits_for_dat_room`,
  `far_atomic_waits_for_busy`, `first_waiter_copy_back_stream`,
  `far_atomic_buffers_one_per_port`, `plain_write_beside_busy_atomic`), the
  `reserve` and `amo` proofs of `kh_fv_pocq_direct`, and the `held_output`
  proof of `kh_fv_pocq_arb`.
- `test_isolation_probe`: withheld reads spread over both SN-F ports,
  withheld snooped dirty data, two withholders' far atomic streams, and a
  waiting atomic beside CopyBacks on both ports.
- `test_reduced_isolation`: the isolation rules on the reduced build, with
  withheld memory reads, far atomics and line-buffer data beside another
  requester's read or atomic, and the first waiter beside CopyBacks.
- `test_far_atomic_stream`: streams of far AtomicLoads from one and from two
  requesters. The single-requester cases miss their bound by 2 cycles per
  atomic and are listed in `dv/known_failures.txt`.
- Mutant rows M138 to M143, M145 and M150 to M156, and gating rows G69 and G70
  (`dv/mutants`).

### Changed

- A read that is decided for direct transfer when it is issued waits for
  its requester to have two DAT credits free before it goes to the SN-F, and
  a far atomic that returns data is sent only while no other such atomic of
  its requester holds an SN-F slot.
- A far atomic that returns data takes its line buffers only while no other
  such atomic of its requester is past its buffer grant, so a withholding
  requester's far atomics hold no buffers while they wait.
- The first beat of a memory line waits while its requester has another
  line half sent on the same SN-F port, so each requester holds at most one
  half-sent line per port.
- While a flow waits for line buffers, a CopyBack or back-invalidation write
  takes a buffer only while such writes hold fewer than four, counted from
  the grants and frees of the cycle before.
- Interface section 6.1 says that only a waiting flow that sends line-buffer
  data loses its place when its requester has no two DAT credits free.
- Timing, each with an assertion against the earlier form. The register
  block decodes an APB write's register in the setup phase, each SF bank
  finds whether a lookup follows from flops and applies the row's error
  last, and the tracker's atomic request arbiter picks in groups of eight.
- The tracker's arbiter reports its held grant (`o_held`), which the read
  mask uses in place of a copy of its own, and loads that grant only with a
  request. `kh_pkg` tests for an atomic that returns data in one function
  (`kh_amo_returns_data`, `kh_mem_wr_amo_data`).
- A formal proof may name a time limit longer than the 420 s of the others,
  and the proofs with the longest limits start first. The line-buffer credit
  proof has 1,800 s and the two longest CAM proofs 900 s.
- The isolation, buffer-waiter, atomic and error tests share their setup
  through `khtb.directed` and `khtb.isolation`.

### Fixed

- A withholding requester's parked memory lines could take every read slot
  of an SN-F port and hold up the reads of other requesters.
  `test_memory_isolation.WithheldReadSlots` covers it.
- CopyBacks could take the buffers freed for the first waiting flow, so an
  atomic beside an endless CopyBack stream never completed.
  `test_buffer_waiter.CopyBackStreamAtomic` covers it.
- Far atomics of withholding requesters that return data could hold the
  line buffers while they waited for the SN-F, and delay another
  requester's far atomic. `test_isolation_probe.WithheldFarAtomicStreams`
  covers it.

## 1.4

Release 1.4 makes requester isolation hold however many requesters withhold
their DAT credits, ends the wait of an atomic behind a stream of
single-buffer flows, and brings the reduced build back to the clock after
synthesis. A flow that
sends line-buffer data to its requester now takes its buffers only with two
of that requester's DAT credits held for the data, in place of the share of
eight buffers per requester, and the first flow that finds too few buffers
free keeps the buffers freed after it. After synthesis the reduced build
meets 360 MHz with 90.1 ps to spare and the full build misses it by 13.7 ps
at two endpoints. The eight blocks that the release touches lay out at both
corners with their equivalence proved.

### Added

- DAT credits held for line-buffer data: each RN port's transmit channel
  counts the credits held for line-buffer beats, memory and forwarded beats
  use only the others, and the link gives the tracker a registered room flag
  per port (interface sections 4.1 and 6.1, microarchitecture section 3.1).
  The line buffers report each reservation and hand back the unused credits
  of a flow at its free.
- The first waiter: the first allocation that the line buffers refuse for
  too few free buffers is the only one offered, beside the reserve users,
  until it fits (interface section 6.1, microarchitecture section 5.2).
- Tests: `test_slow_consumer` cases with four and with eleven withholding
  requesters, requesters that grant two DAT credits, and atomics among
  streams of writes from one and from four ports. Unit testbench cases in
  the link (`tb_link_reserve`), memory and tracker testbenches, and the
  proofs `kh_fv_pocq_direct` and the reserved-credit and line-buffer credit
  properties. `test_power_qchannel` cases of a quiesce asked while a
  withholding requester's reads wait for its credits. The RN link model
  fails a test that sets an RN port's DAT credit limit below two.
- Mutant and clock-enable fault rows for the held credits, the first waiter
  and the send flag (`dv/mutants`).

### Changed

- An RN port must grant at least two DAT credits (interface section 4.1).
- A read whose line goes to it by DMT frees its line buffer before the
  memory data is sent, so its held credits are back first.
- The requester share `DBUF_RN_MAX` is removed, with its room flags.
- The `test_slow_consumer` cases of withholding requesters now have them
  grant two DAT credits, and check that no line buffer is held for them.
  The `test_dct` and `test_snoop_errors` cases of a requester that holds
  its credits grant it two before each read.
- Interface sections 4.1 and 6.1 and the README state that a withholding
  requester's flows keep their tracker entries, so its requests can fill
  the low class, and bound an RN-F read beside a withholder only while its
  class has a free entry.
- Timing, each with its behaviour kept and an assertion against the
  earlier form where the logic was rewritten: admission forms its claim
  bases a cycle ahead and checks its credits without a carry chain; the
  RN request buffers hold the older slot's ingress bits, and the data
  receive buffers the head fields that the line buffers and the memory
  requester decode, in registers; the memory requester picks its output
  stage's source and slot ahead of the line buffers' write ready and its
  drain slots in groups of eight; the tracker's issue arbiters pick in
  groups of eight and the exclusive monitor takes a set flag decoded per
  entry; the tracker grants line buffers from its own count, with kept
  copies of its waiter and direct allocation flags; the line buffers load
  their map from the free picks and decode a beat's merge level at
  ingress; the snoop filter keeps copies of its victim line per 16
  contexts and of a sweep's row select per macro; and the link's error
  unit keeps copies of its held flags per group of slots.

### Fixed

- Four or more requesters that withheld their DAT credits held every
  general line buffer, so the line-buffer flows of other requesters waited
  for their credits. `test_slow_consumer.WithheldLineBuffersFourRequesters`
  passes and leaves the known failures.
- A requester's atomic could wait as long as its own single-buffer flows
  kept its share busy, since each freed buffer went to the next of them.
- Synthesis missed the clock in both builds.

## 1.3

Release 1.3 mends port-level defects found on the laid-out design and
corrects the specification where it and the design differed. A forward
whose owner has answered with Fwded keeps its beats when its context is
reused, clean snoop data is never written to memory, a quiesced node whose
clock is stopped can ask for it back, exclusive pairs work before a node
connects, one requester can no longer take every line buffer, and
`VB_USED` counts waiting victims. The SF macros' retention and off states
reach the ports, and the Q-Channel synchronizer is constrained and placed
as one. After synthesis the full build misses the clock by 120.5 ps and
the reduced build by 41.3 ps, in paths that this release did not change. The five blocks that it touches lay out at both corners with their
equivalence proved.

### Added

- `o_sf_macro_retain` and `o_sf_macro_off`, the retention and off state of
  each SF macro for the chip's retention control and power switches, and
  `SF_MACRO_WAKE` (64 cycles), the time a grow waits after powering a
  macro up before it is read or swept (interface sections 2, 4.4 and 9.2).
- A share of `DBUF_RN_MAX` (8) line buffers per requester for its flows,
  CopyBacks apart, so up to three requesters that withhold their DAT
  credits leave the others room (interface sections 4.1, 6.1 and 6.8). The
  tracker keeps a registered room bit per context and passes over a
  request whose port has no room.
- A layout step that places the synchronizer's second stage beside the
  first with the wire between them kept from buffering, and a layout report
  check that fails the power manager's block when the stages are apart,
  buffered or on different clock nets, or when the wake path to
  `o_qactive` is not timed.
- Tests: `test_dct` cases of a forward that outlives its released context
  on both channels, `test_snoop_errors.CleanSnoopDataDiscarded`,
  `test_slow_consumer` cases with one, three and four withholding
  requesters and with same-line writes at a full share,
  `test_power_qchannel` wake-ups with the clock stopped by each wake input,
  `test_exclusive` pairs of a node that is not connected, the new module
  `test_lifetimes` (CompAck 5,000 cycles late, twelve reads and twelve
  writes behind a slow SN-F), `test_regs` and `test_regs_reduced` cases of
  waiting victims, and `test_power_ways.MacroPowerPorts`. Unit testbench
  cases in the link, memory, tracker, exclusive monitor and power manager
  testbenches. The testbench top can stop the design's clock.
- Design review section 10 with the findings on these fixes.

### Changed

- `o_qactive` follows the wake inputs without a clock edge while the node
  stops or is quiesced, and SYSCOREQ counts towards it only while a connect
  or disconnect handshake is pending, so connected nodes no longer hold it
  high (interface sections 1 and 9.4).
- A node's exclusive monitors are cleared once, when it disconnects, and
  otherwise follow the same rules whether or not it is connected (interface
  section 6.11).
- `i_qreqn` is a false path into the synchronizer's first stage, and the
  second stage takes the first's output over a bare wire with zero hold
  uncertainty (`syn/kh_hnf.sdc`). Synthesis keeps the synchronizer as
  written.
- The RAM wrapper's simulation model marks the rows of an off array lost in
  both builds.
- The specification states the shrink sweep's steps, a forwarded read
  reaching an RN-I before its ReadReceipt, low-class retries during the
  initialization sweep, the credits per receive channel, `o_pready` after
  reset, `home_nid` of SN-F write data, DMT poison from snoop errors, the
  lag of counter reads, `SWEEP_BUSY` and `WAY_BUSY`, PCrdGrant to a port
  whose RSP queue is full, the port of a far atomic's snoop error and the
  monitor after an exclusive read with an error. The far AtomicLoad
  snoop-error test expects the line's SN-F port.

### Fixed

- A ReadOnce served by direct cache transfer lost its forwarded beats as
  strays when its context was reused and the owner answered the new
  transaction's snoop before sending them.
- WriteUniquePtl wrote a clean snoop copy with every byte enabled, and a
  DERR on that copy poisoned the whole line in memory.
- A quiesced node whose clock was stopped could not raise `o_qactive`.
- An RN-F that was not connected got EXOK for exclusive reads while its
  exclusive stores always failed.
- One requester that withheld its DAT credits could take every general
  line buffer and stall the other requesters.
- The tracker's assertion that an entry releases within 4,096 cycles
  stopped legal runs. It is removed.
- `OCC_STATUS.VB_USED` left out victims waiting for their line.

## 1.2

Release 1.2 takes the idle node's clock power down to what decides when a
gate opens. Every RAM macro now takes its clock through gates of its own,
one per macro row and, for the register files, one per port, and the
register block, the memory requester's request and room registers, the
line buffers' send registers and the SF occupancy flag moved behind gates.
Of the register bits that stayed on the free-running clock (1,618 in the
full build of release 1.1), 90 are left: the power manager's, which decide
when gates open, and the SF read-block registers. The idle power of the
reduced netlist fell from 30.23 to 6.48 mW and the energy per request
from 164.1 to 105.9 pJ (`make power`). The cover holes that no test reached are closed by new
tests, the random modules ran on seeds 25 to 100 under the simulator and
41 to 60 under Verilator, and on seeds 1 to 10 under both on the RTL of
this release, with every run passing, and the mutant table is killed or
proved in full.
The full build misses the clock after synthesis by 99.3 ps, in paths
that this release did not change, which the known issues list with the
attempts made at it. The reduced build meets it, and the eight changed
blocks lay out at both corners with their equivalence proved.

### Added

- Clock gates on every RAM macro: one per 256-row block of an SF macro,
  opened by a registered superset of the block's access and closed in
  retention and off, and a read and a write gate on the line-buffer RAM and
  on each memory port's parking RAM. The flop arrays of the default
  simulation build take the same gates, and their off model stays on the
  free clock, so an array that was off still reads as unknown. Hold
  assertions check that no chip enable or write meets a closed gate and
  that no read data is used from a cycle in which the block was not
  clocked (gating rows G36 to G42).
- Gates of the register block: APB state and configuration, status, one
  per counter event sample, the count of `CNT_CYCLES` and `CNT_CG_PIPE`,
  the error valids and one per error payload (gating rows G53 to G60).
- A gate on the memory requester's read, decision and write registers,
  opened by the arriving and the held valids, one on each port's
  requester room, and the SF occupancy change flag on the SF shared gate
  (gating rows G45 to G49). The line buffers' send register and send room
  have a gate of their own.
- `test_idle_power`: one read then a long idle, one counted event and one
  corrected error then idle, the interrupt with the APB idle, counters
  stopped and cleared, counters stopped under traffic, and a grow after the
  macros were off, for the review findings I1 to I5
  (`doc/design_review.rst`, section 9).
- `test_cover_holes`: node sweeps at 8 and 4 ways beside way-change sweeps,
  exclusive reads that fail on DERR or NDERR data, and damaged-set read
  misses that snoop several holders. `test_snoop_errors` answers a snoop
  with an error in ReadOnce, ReadClean, ReadNotSharedDirty, MakeUnique,
  WriteUniqueFull and every atomic.
- Unit testbench cases: a decision that overtakes its read and a single
  read followed by idle cycles in the memory requester's, and single events
  then idle, the interrupt with the APB idle, and counter stop and clear in
  the register block's.

- Mutant rows M102 to M114 put back the faults of rows that left the table
  while the job of their lines is still done, on the lines that now do it
  (`from` column, testbench guide section 5.2).
- Mutant proofs from reset (`method=reset`): SymbiYosys proves a miter of a
  module and its mutant unbounded, for faults that differ only in states
  never reached after reset.
- Mutant proofs by named pairs (`method=pairs`, with `arrays=registers`):
  every named signal of the two copies is paired and proved equal from the
  other pairs, for modules with gated clocks whose arrays the mutant gives
  another write port.
- Tracker testbench cases `replay_tick_held0` and `replay_tick_held5`: a
  replayed lookup with no victim free waits the eight steps of the replay
  tick, also while another entry is held open.
- Tracker testbench cases `direct_buffer_limit_atomic` and
  `direct_buffer_limit_refused`: with 24 line buffers held, a direct snoop
  decided in the cycle of an atomic's allocation is granted the 28th buffer,
  and with 25 held the direct path is refused until a free brings the count
  down (design review E5). The testbench's line-buffer model counts an
  allocation's size, and its atomic unit answers.
- The three error-report unit testbenches (tracker, SF bank, link) share
  one sweep of two events at every offset from -3 to +3 cycles, whose table
  marks an offset where no case ran.
- `make pnr` prints from a clock report of each block the clock arrival at
  the registers, at the macro clock pins and at their gates, and the worst
  slack at those gates' enables and on paths into and out of the macros
  (microarchitecture section 13.4).

### Changed

- `o_irq` is registered from the next interrupt status and enable, so it
  changes in the cycle in which they do (interface section 10.5).
- The interface specification states that a node's clean-up sweep may
  start in the cycle after its SYSCOREQ is sampled low, before SYSCOACK
  falls (section 9.1), that direct memory data with DERR is poisoned in
  every chunk (section 6.1), and that an SN-F response error sets
  `SN_RESP_ERR` within three cycles whether it is logged or not (section
  10.5).
- The tracker's send and forward room vectors cover every value of the
  4-bit port index, so no read passes their end.
- The round-robin arbiter takes its next pointer from the requests instead
  of from the grant, which is the same value with one prefix chain less on
  the path.
- `make coverage` fails on a line of `holes.txt` that matches a cover point
  that is hit, or no cover point at all.

- `make mutants` runs the gating rows first and then the whole mutant
  table. The runner starts the proofs first, prints the seconds of each row,
  then the counts of killed, proved, waived, surviving and not-run rows, and
  then every row neither killed, proved nor waived. It fails with more than
  two waived rows.
- Each mutant row records its present line (`now`) and a digest of the
  lines around it (`near`), written by `run.py --follow`, which follows the
  row from the commit that gave it its file, line and fault. The runner
  applies a row only at that line, so a clone without history runs every
  row, and a clone with history first checks every recorded line. No row
  moves to the nearest line of equal text any more. M24, whose line was
  gone, left the table.
- A mutant row's test run, and each step of its proof, may take 1800 s of
  wall-clock time (900 s for a test and 800 s for a proof before). Job
  counts default to the cores the process may run on.
- `.ci/run` fetches the history of a shallow clone where its origin can be
  reached, and says so where it cannot.
- The routed-netlist equivalence target is named `make pnr-equiv`.
- The link receive channel's arrival-order check is written once, below its
  two storage branches, and shown by eqy to leave the synthesized logic of
  each of its four parameter sets unchanged.
- A mutant or gating row whose test is a top-level module ends that module
  at its first failed test, which shortens the killed rows. A gating row
  whose stopped run lacks its hold assertion runs the whole module again.
- Mutant proofs collect memory ports before optimisation, so eqy pairs
  them in source order. M20, M45 and M114 are proved, and M27 is killed by
  the tracker testbench.
- Specification section 8: two requests to one line complete in the order
  their completions are sent, and CompData counts as sent when its last
  beat enters its port's egress queue.
- Microarchitecture section 7 describes the replay tick.
- `make power` splits the idle power, the power added by the load and the
  energy per request into macros, registers, clock gates, other cells and
  leakage. Synthesis estimates each dump twice more, with the macros' and
  with the clock gates' power taken out of copies of their libraries, and
  the target fails when the estimates differ elsewhere or a group that the
  netlist holds comes out zero (microarchitecture section 13.6.1).

### Fixed

- The reference model accepted a snoop error on the CompData of a far
  AtomicLoad, AtomicSwap or AtomicCompare, which carries only the SN-F's
  error. The RN-F model kept a clean copy of read data that arrived with
  DERR, and now drops it.
- The memory requester testbench counted a run cut off by its time-out
  before the first case ended as a pass.

- The reference model did not accept a ReadOnce without CompAck whose last
  beat, held by the requester's DAT credits, reached its port after the
  next request of the line completed.
- The idle check could start its window before the last SN-F Comp of an
  AtomicStore's memory write.
- The tracker and register unit runs under the simulator did not pass their
  seed to the testbench, so a second seed repeated the first one's stream.
- A clone without history, as CI takes, counted 52 mutant rows as gone,
  because the runner could place them only through the history.

## 1.1

Release 1.1 meets the clock after synthesis of both builds, lowers the
clock power per request and closes the open verification points of
release 1.0. Every tracker entry's clock-gate enable is now formed from the
entry's own registers, and the direct snoop's buffer count from registered
events. The links clock each storage register only when it is written. Two
faults that lost or corrupted state were found and fixed: a tracker entry
could log one of two SN-F errors of one flow, and a line buffer's merge
stage could take the byte levels of a second buffer. The README gives the
figures and the known issues.

### Added

- `make power`: idle power and energy per request of the reduced netlist,
  from synthesis's power estimate on port dumps of the idle node and of the
  mixed trace at quarter load (`test_power_trace`).
- `make area` counts the clock gates and the register bits on the
  free-running clock of each unit.
- `test_sf_activity` and `test_bandwidth` report `CNT_CG_TRK` per
  `CNT_REQ`, the tracker's clock-enable cycles per allocated request.
- Error events meeting at every offset from -3 to +3 cycles: unit
  testbenches of the register block, the links' error collector, the
  tracker's error report and an SF bank's error report, and the top-level
  `test_error_meetings`, which sweeps every pair of sources that can report
  in one flow and runs far atomics with two errors beside stray CompAcks.
- `test_regs.QosThresholdBothSides` pins a QoS threshold change to the
  cycle on both sides.
- A proof of the DAT receive channel with its data buffer at depths 3 and
  4, bound into the simulations as well, and `make formal-link`.
- The seed sweep runs under Verilator too, on one build for every seed,
  with a time limit per run.
- Gating rows for the new clock gates of the links, the exclusive monitor,
  the atomic unit and the admission lanes, and for the tracker entry's
  response term.
- Seed tests `test_random.BackpressureEveryChannelSeed77004` and
  `BackpressureEveryChannelSeed97004`, run in that order, and the memory
  unit case `stale_match`.

### Changed

- A tracker entry's and a victim context's clock-gate enable is formed from
  its own registers, requests and registered events, with a registered
  replay wake, and no grant, arbiter, shared count or CAM compare reaches
  it. An entry's clock now also runs while it asks and is not granted.
  The change was reviewed before its RTL (design review section 8).
- The direct snoop's count of line buffers in use is updated from
  registered take and free events, and the direct decision reads the count
  and both events.
- The ordering unit counts a predecessor as done in the cycle of its
  registered release, so a held Comp request of an ordered RN-I write no
  longer falls before its grant.
- The links' data receive buffers write each flit once into a ring, with a
  clock gate per entry. The shared egress gate is replaced by a gate per
  transmit link and per data merge FIFO.
- The exclusive monitor's and the atomic unit's request registers and
  each admission lane's allocation register have clock gates of their own,
  so they load only with a request.
- kh_mem's spare write register is removed. Its write ready is registered
  from the next state, and the tracker keeps a write in its output register
  while kh_mem's write register is full.
- Admission forms its reject and lane picks for every value of the late
  grant and room flags. The line buffers form their free-count flags from
  the map in the cycle of the request, register each port's send room, and
  decode a beat's source from the write grant.
- The clock uncertainty of hold checks is 30 ps, apart from the 100 ps of
  setup.
- The testbench holds every assertion off until the design's first reset
  edge, and fails a run that never sees one.
- The specification states the cycle from which a new QoS threshold
  applies when the access phase waits, that an SN-F error on a far
  AtomicLoad, AtomicSwap or AtomicCompare's write of snoop data is logged,
  and what a tracker entry's enable covers.

### Fixed

- A tracker entry kept one waiting flag for its errors, so a second SN-F
  error of one flow (a far atomic's snoop response and its write of the
  snoop data) was lost when it arrived before the first was granted. The
  entry now counts its SN-F errors apart from a missing CompAck, and the
  report carries the count.
- The line buffers' merge stage kept its owner match after the beat had
  left. Once a freed context's buffers were granted again, the kept match
  could hit two buffers of one place, and their rows took the OR of both
  byte levels. The row hit now takes the stage's valid.
- The data buffer unit testbench took the flits it expected from the
  design's push, so a dropped flit that was kept went unseen.
- The request-buffer proof summed its credit bound at two bits, so a sum of
  four wrapped.
- The layout's constraints gave input delays to the data merge's per-port
  gated clock ports, and its equivalence check named the vector port.

## 1.0

The first release holds every feature of the requirements, built and tested
at the top level: credited links with activation and reset as an abort,
two-lane admission with QoS classes, retry and protocol credits, the
64-entry tracker with its hazard CAM, wait lists and flow engines, the
32,768-entry snoop filter with SECDED, victims and sweeps, snoops with
direct cache transfer, speculative reads and direct memory transfer on two
SN-F ports, 32 line buffers with merging and poison, near and far atomics,
the exclusive monitor and RN-I ordered streams, coherency disconnect, way
shutdown with macro retention and off states, the Q-Channel, the APB
register block with its error log and counters, and clock gates on every
tracker entry, buffer and pipeline. The reduced build is laid out block by
block with no negative slack at both corners and every routed block proved
equal to its RTL, and the synthesized netlist passes a top-level test and
the reset X check. The clock is missed after synthesis of the whole design,
and the README's known issues give the figures and every other open point.

### Added

- Each request is checked and classed when its REQ flit arrives, and the
  five resulting bits travel with it through a two-slot request head whose
  pop moves only valid bits and a select register. A change of the QoS
  threshold applies to requests that arrive after the write
  (`test_regs.QosThresholdAtArrival`), and the testbench checks each
  RetryAck class against the threshold in force when its flit arrived.
- Receive-link proofs at 3 and 4 credits, with flit order and head-slot
  invariants, and the admission review (design review section 7).
- A setup margin of 180 ps on every clock-gate enable, in synthesis and
  layout alike, for the lead of the gate's clock over its registers.
- `make bandwidth-seeds` runs ten seeds.
- Layout repairs hold to a 20 ps margin, and again on the routed layout
  where routing left a miss.
- One sourced script holds the cocotb environment and the step that
  charges simulator errors to the running test, for both simulators'
  runners. `make coverage` fails on a property that samples a net declared
  inside a generate loop a cycle late.
- Tests kept from seed sweeps and their reductions:
  `test_random.BackpressureEveryChannelSeed3004`,
  `test_random.RandomMixedSeed13002`, `test_random_seeds.Seed10103`,
  `test_dct.ForwardedReadOnceBeforeBackInvalidation` and
  `test_dct.ForwardedReadOnceOvertaken`, and a tracker unit case of
  requests on consecutive cycles.
- Requester isolation of line-buffer data: a send queue per RN port in the
  line buffers, per-port room reported to the tracker, and a send grant that
  passes over requesters without room.
- Clock gates for the tracker's shared logic, the line buffers' shared
  logic, the snoop filter's victim buffer, sweeps and arbiters, the register
  block's counters and error log, the memory requester's error report, one
  gate per link receive channel, and the exclusive monitor's lines and
  valid bits.
- Stray CompData (no forward asked for it) dropped at the link and logged,
  with four forward slots per requester.
- SF occupancy recounted by every node sweep.
- `make coverage` (line, branch and cover points under Verilator), `make
  formal` (35 SymbiYosys properties), `make bandwidth-seeds`, `make area`,
  `make pnr`, `make pnr-equiv`, `make netlist-sim` and `make netlist-xcheck`.
- Flows on the RAM macro build (`test_macro_build`), and directed tests for
  the review findings P1 and D3, interrupt causes of unlogged SN-F errors,
  far atomics with two errors, line-buffer isolation and occupancy drift.

### Changed

- Admission budgets are formed from compares of the tracker's counts, and
  the allocation register loads on every edge of its gated clock.
- The atomic ALU has three stages with a prefix adder and a block compare,
  decodes its request with the TxnData beat and registers the tracker's
  request at its input.
- A read beat that finds its direct egress FIFO empty is sent in the same
  cycle, so the data stage of a read takes 3 cycles instead of 5.3 and every
  seed of the read bandwidth test is above the target.
- The clock-gate wrapper takes the reset as an input and holds the gate
  open during reset.
- The SF bank finds a hit's change per way beside the tag compare, and its
  L3 row copies load without the error summary. kh_mem keeps a spare write
  register so that its write ready comes from a flop. The line buffers form
  their free-count flags and each port's send room from registered state,
  and the send arbiter ranks requests without the line buffers' ready. The
  exclusive monitor registers its any-set flag.
- The specification states that a hit that changes no entry updates the
  macro level of the pseudo-LRU, and that a forwarded ReadOnce without
  CompAck releases without waiting for its data.
- Lookups carry the snoop plan and forward fields through the snoop filter,
  and the first snoop is issued from a register a cycle after the result.
  The single-owner hit now reaches its forwarding snoop in 8 cycles.
- Registers between units: the tracker's memory decisions, writes and
  buffer reads, kh_mem's inputs, the register block's inputs, kh_snp's
  finished groups, and the line buffers' allocation flags.
- Line buffers find a context's buffers by an owner held per buffer.
- RN REQ and DAT receive buffers hold 3 flits.
- A node that a lookup counted is snooped and awaited even when its
  SYSCOREQ falls in that cycle (review finding P1).
- A receive link keeps its acknowledge through the last RUN cycle, so a
  credit granted then is returned before STOP.

### Fixed

- Three hold properties of the links checked port 0's ready for every port,
  and the snoop unit's hold property and the exclusive monitor's line-hold
  property failed under Verilator, which samples a loop-local net of every
  copy from the first. All now read nets declared outside the loop and pass
  under both simulators, and the snoop-filter and tracker unit testbenches
  are back in `make coverage`.
- The tracker unit testbench lost requests under Verilator, whose
  nonblocking assignments from a task that waits on a clock land in source
  order. Requests are now staged and driven at the falling edge.
- The reference model ordered a forwarded ReadOnce without CompAck at its
  data instead of its snoop, and kept forwarding snoops by line and entry
  after the entry was reused.
- The idle-gating check measured its window from a completion that a late
  SN-F write Comp could follow, and ended before an AtomicStore's NewData
  write had landed.
- The SF victim buffer's gated clock port was missing from its equivalence
  check.
- The exclusive monitor's lines and valid bits were clocked in idle cycles.
- Out-of-range reads of the 80-context arrays of the line buffers.
