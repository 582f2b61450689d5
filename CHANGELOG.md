# Changelog

## Unreleased

Release 1.0 waits for the clock at synthesis, a layout of the current RTL
with no negative slack at both corners, and the netlist checks on it. The
README's known issues list what is missing.

### Added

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
  `make pnr`, `make eqcheck`, `make netlist-sim` and `make netlist-xcheck`.
- Flows on the RAM macro build (`test_macro_build`), and directed tests for
  the review findings P1 and D3, interrupt causes of unlogged SN-F errors,
  far atomics with two errors, line-buffer isolation and occupancy drift.

### Changed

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

- The exclusive monitor's lines and valid bits were clocked in idle cycles.
- Out-of-range reads of the 80-context arrays of the line buffers.
