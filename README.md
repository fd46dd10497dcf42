# Hoarfrost-PMC

Hoarfrost-PMC is a pooled-memory controller. It serves eight credit-based
host ports across eight AXI4 DDR5 subchannel ports, maps 2 TB of device
memory to hosts in 256 MB extents and protects every 64 B line with an
RS(80,64) code whose symbols are laid out so that a whole failed x4 device
can be corrected. It is written in SystemVerilog for one clock of 425 MHz on
ASAP7.

```
 host h (x8)                                                    subchannel s (x8)
 req -> host port -> decode -> firewall+alloc -> queue[h] -> scheduler s -> ECC encode -> AXI AW/W
                                    |                                  +-------------------> AXI AR
                               tracker (entries, 64 KB write buffer)
 rsp <- host port <- response switch <- return buffer s <- fast check s <------------------ AXI R
                                     <- completions s  <----------------------------------- AXI B
                                        merge s (partial writes) -> scheduler s
```

## Features

| Feature | State |
|---|---|
| Host ports: request and response credits, 256-entry tag table with 5-bit generations, opcode and mask checks, poison in and out, per-request timeout, fatal state on protocol errors | built |
| Host port reset (drain and abort) | not built: the input is ignored and `host_port_rst_done_o` stays low |
| Address decode: eight windows per host, 1-, 2-, 4- or 8-way interleave at 256 B or 4 KB | built |
| Pool map: 8,192-entry extent table, static partition loaded after reset | built |
| Dynamic extent manager: add, read-only share and release with revoke, drain snapshot and release timeout | built and unit-tested; its command port is tied off at the top level until the register block drives it |
| Firewall: per-host permission copies, ownership and write checks, error response without data, violation records | built (the records wait for the error manager) |
| Tracker: 1,024 entries in eight banks, 32 reserved and at most 256 per host, 64 KB write buffer in SRAM macros | built |
| Scheduler: eight host queues, weighted round robin by QoS class, line-order check against every busy context, pending list, per-host context caps | built |
| RS(80,64) encoder and fast check, poison marking, normal, degraded and spared layouts | built (the failed-device table stays empty until the error manager exists) |
| Read-modify-write for byte-masked writes | built |
| Return buffers with in-order release and a response switch (one iSLIP iteration) | built |
| Corrector (Berlekamp-Massey, Chien, Forney, erasure mode) | not built: lines needing correction are returned poisoned |
| Error manager, event queue and MSI | not built: `msi_valid_o` stays low |
| Patrol and demand scrubber, sparing engine | not built |
| Register block and C register header | not built: every APB access completes with PSLVERR |

The default build and the minimal build (without scrubber, sparing engine
and extent manager) have the same ports. Select the minimal build with the
define `HF_BUILD_MINIMAL`. The minimal build leaves the extent manager and
its table out, so partitions stay as loaded at reset. The scrubber and the
sparing engine are not built yet.

## Running

```
make ci        # lint, elab, test and the landed units' mutants, as run by .ci/run
make lint      # Verilator -Wall and slang on the default and minimal builds
make elab      # Yosys elaboration: no latches, loops, undriven or multiply driven nets
make test      # unit and top-level tests
make model     # Murphi models under Rumur (outside CI)
make synth     # per-unit synthesis and timing on ASAP7 (outside CI)
make mutants   # every mutant row
make pnr       # layout of the two-host, two-subchannel build (outside CI, not yet run)
```

The tools are Verilator 5.052, slang, Yosys with `read_slang`, gcc and
Python 3. Regenerating the ECC vectors needs the Python packages galois and
reedsolo.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, protocol, ordering and outcomes |
| `doc/microarchitecture.rst` | Units, their contracts and the latency budget |
| `doc/ecc.rst` | The code, layouts and test vectors |
| `doc/verification.rst` | Testbench, reference model and tests |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/models.rst` | Murphi models |
| `doc/mutants.rst` | Mutant flow |
| `doc/synthesis.rst` | Synthesis and layout flow |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, eight hosts, random 64 B lines, 2:1 read:write, 80-cycle memory read latency, 20,000 cycles after warm-up | at least 0.85 of line rate | 0.903 AXI commands per cycle per port | `make test-top` (throughput) |
| Unloaded read with a zero remainder, accept to first response beat, memory time excluded | at most 20 cycles | 17 cycles | `make test-top` (latency) |
| Responses per cycle of hosts 1 to 7 while host 0 withholds its response credits | no more than 10% below the run without host 0 | 5.85 without, 6.18 with | `make test-top` (withhold) |
| Two-device miscorrection rate, theory against 500,000 trials with one erased device plus one garbled device | agreement within statistics | 2.36e-4 theory, 2.28e-4 measured | `make test-rs` |
| Corrected read latency, port reset retirement time | 48 cycles, 2,048 cycles | not measured: corrector and port reset not built | |
| Cells and slack per unit at 425 MHz on ASAP7 | slack at least 0 | see `doc/synthesis.rst` | `make synth` |

## Known issues

| Item | Reason |
|---|---|
| Corrector, port reset, error manager, scrubber, sparing engine and register block | Not built yet (see Features). Lines needing correction are returned poisoned. |
| `test-top` perm_err and ext_* fail | Windows and extent commands are set through the register block, which answers every access with PSLVERR until it is built. The extent manager's unit test (`test-host` pool_map) and the firewall's unit test cover the logic. ext_events and ext_timeout_closed also need the error manager's event queue. |
| Timed-out release | An extent whose release timed out stays closed to every host, and every later command on it is refused, until the block is reset. |
| Extent mutants | Rows M045 to M048 are drawn for `hf_ext_mgr.sv` (numbered after the rows other units added meanwhile). M045 and M046 are killed by the pool map test; M047 and M048 are not run yet and are expected to be equivalent, so the unit is not yet in `MUTANT_CI_UNITS`. |
| Size | `make synth` gives about 95,000 cells per host slice and 182,000 per subchannel slice, about 2.2 M for the full block against the plan's 0.8 M. The two-host, two-subchannel layout build is far beyond what one layout run handles here, and `make pnr` has not been run. |
| Tracker and full top synthesis | `hf_tracker` and the two-host, two-subchannel top did not finish synthesis in the time given, so they have no cell or timing figure. |
| Timing margin | Unit slacks are measured after buffering without wires. The deepest paths are the scheduler's arbitration and the host port's tag lookups. |
| Write contexts with several silent hosts | Four hosts that all withhold response credits can hold 64 write contexts of a subchannel, more than the 56 that host traffic may use, and then stall writes there for every host. One silent host cannot. |
| Bank conflicts | With every subchannel on one write buffer bank the round-robin wait reaches 7 cycles, not the single retry cycle the plan assumed. |
| Mutants M002 and M010 | Waived with written reasons and no formal proof (see `dv/mutants/waivers.tsv`). M016 is proved equivalent only at a reduced tracker size. |
| CI time | `make ci` takes close to an hour on eight cores, mostly the two top-level builds and one mutant's equivalence proof, against an aim of ten minutes. |
| Murphi models | Cut to fit five minutes. Tag generations and port reset are in neither model (see `doc/models.rst`). |
