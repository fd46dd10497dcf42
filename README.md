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
 rsp <- host port <- response switch <- return buffer s <- check, corrector s <------------ AXI R
                                     <- completions s  <----------------------------------- AXI B
                                        merge s (partial writes) -> scheduler s
```

## Features

| Feature | State |
|---|---|
| Host ports: request and response credits, 256-entry tag table with 5-bit generations, opcode and mask checks, poison in and out, per-request timeout, fatal state on protocol errors | built |
| Host port reset (drain and abort) and fatal-state retirement: latched request from the input or register, removal of queued descriptors at the scheduler queue heads, responses of issued commands dropped with their entries freed, tag generations stepped, fresh credits after the last old entry is freed | built (the register request and drain bit wait for the register block) |
| Address decode: eight windows per host, 1-, 2-, 4- or 8-way interleave at 256 B or 4 KB | built |
| Pool map: 8,192-entry extent table, static partition loaded after reset | built |
| Dynamic extent manager: add, read-only share and release with revoke, drain snapshot and release timeout | built and unit-tested; its command port is tied off at the top level until the register block drives it |
| Firewall: per-host permission copies, ownership and write checks, error response without data, violation records | built (the records wait for the error manager) |
| Tracker: 1,024 entries in eight banks, 32 reserved and at most 256 per host, 64 KB write buffer in SRAM macros | built |
| Scheduler: eight host queues, weighted round robin by QoS class, line-order check against every busy context, pending list, per-host context caps | built |
| RS(80,64) encoder and fast check, poison marking, normal, degraded and spared layouts | built (the failed-device table stays empty until the error manager exists) |
| Read-modify-write for byte-masked writes | built |
| Return buffers with in-order release and a response switch (one iSLIP iteration) | built |
| Corrector in every subchannel: syndromes, four inversion-free Berlekamp-Massey units, Chien search at 20 positions a cycle with Forney beside it, erasure mode for a failed or spared device, one line every 4 cycles | built (records are counted per subchannel until the error manager takes them) |
| Error manager: per-device counts and leaky buckets, failed-device marking, 256-entry poison list, 64-record event queue with overflow record, MSI | built and unit-tested (`make test-errmgr`), not yet connected at the top level, so `msi_valid_o` stays low |
| Patrol and demand scrubber, sparing engine | not built |
| Register block: APB3 without wait states, shadow and active copy of every setting with one atomic commit, error injection into the encoded line of chosen writes, per-subchannel line counters | built (status of the units still to be built reads zero) |
| C register header `sw/include/hf_pmc_regs.h` with offsets, fields and reset values | built, checked against the design by the register tests |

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
make synth-kinds  # generic cells of each slice by kind (outside CI)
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
| Cycles added to a corrected read at an unloaded port | at most 48 cycles | 29 cycles | `make test-top` (corr_latency) |
| Throughput as above with one device returning garbage in one rank of every subchannel | 0.85 of line rate, as planned | 0.875 AXI commands per cycle per port, a quarter of the reads corrected | `make test-top` (throughput_dead) |
| Corrector latency, input handshake to output valid | at most 48 cycles | 29 cycles (normal layout) and 22 (erasure) at one line every 4 cycles, 44 with lines offered every cycle | `make test-corr` |
| Corrector accept rate with lines offered every cycle | at least one line every 4 cycles | 0.250 lines per cycle | `make test-corr` |
| Two-device miscorrections, corrector against theory, 500,000 trials each | agreement within statistics | normal layout 0 (theory 1.5e-9), erased device plus one garbled device 120 (117.9 expected) | `make test-corr` |
| Port reset under full traffic: retirement time from request to done, and the other hosts' responses per cycle in that window against the same window without the reset, abort mode, drain mode, and drain mode for the lowest-weight host with a garbled device | at most 2,048 cycles, at most 10% lower | not yet measured on the port reset RTL | `make test-top` (prst_target_abort, prst_target_drain, prst_target_low) |
| Cells and slack per unit at 425 MHz on ASAP7 | slack at least 0 | see `doc/synthesis.rst` | `make synth` |

## Known issues

| Item | Reason |
|---|---|
| Scrubber, sparing engine, extent manager and register block | Not built yet (see Features). |
| Error manager at the top level | Built and unit-tested, but not instantiated in `hf_pmc_top` until the corrector's record port and the register block are in. |
| Error manager input queues | A record storm beyond one device update per cycle overflows the per-source input queues (four records per subchannel). The lost events are counted in the overflow record, but the counts and poison entries of the lost records are lost too. |
| Corrector size | `make synth` gives 69,365 cells (9 register-file macros) for one `hf_corrector`, against about 25,000 in the plan. Most of it is the four locator units (39 multipliers each) and the 20 search lanes with their inverse tables. |
| `test-top` prst_reg fails | A port reset requested through `HOST_CTRL` needs the register block, so the test reports that it cannot run. Until then drain mode and the QoS classes of the containment tests are set by forcing the top level's runtime settings in the testbench. |
| `test-top` perm_err fails | With the default map a host reaches only its own extents, and only the register block can change the map, so `HF_ST_PERM_ERR` cannot be produced at the ports yet. The firewall's unit test covers it. |
| Size | `make synth` gives about 95,000 cells per host slice and 182,000 per subchannel slice, about 2.2 M for the full block against the plan's 0.8 M. `doc/synthesis.rst` names the largest consumers and the proposed reductions. The two-host, two-subchannel layout build reduces only the host and subchannel counts and does not fit one layout run here (its two subchannels' ECC networks alone map to 73,000 cells), so layout has to run unit by unit. `make pnr` has not been run. |
| Full top synthesis | `hf_tracker` is now mapped module by module (218,176 cells, +787 ps after buffering, `make synth`). The two-host, two-subchannel top was run through the layout flow's own synthesis, which did not finish in two hours, so it has no cell or timing figure yet. |
| Timed-out release | An extent whose release timed out stays closed to every host, and every later command on it is refused, until the block is reset. |
| Timing margin | Unit slacks are measured after buffering without wires. The deepest paths are the scheduler's arbitration and the host port's tag lookups. |
| Write contexts with several silent hosts | Four hosts that all withhold response credits can hold 64 write contexts of a subchannel, more than the 56 that host traffic may use, and then stall writes there for every host. One silent host cannot. |
| Bank conflicts | With every subchannel on one write buffer bank the round-robin wait reaches 7 cycles, not the single retry cycle the plan assumed. |
| Mutant M002 | Waived with a written reason and no formal proof (see `dv/mutants/waivers.tsv`). |
| Mutants M016 and M044 | M016 is proved equivalent only at a reduced tracker size, and M044 only at two hosts and eight read and write contexts. |
| Mutant M040 | Survives `make test-corr`. It changes the inverse-table entry for zero, which the Chien search reads only at a repeated root of the locator, and such a line is marked as failed and returned without correction. There is no eqy proof, because the search's own outputs differ and the masking depends on the root count of a whole line, so `make mutants-ci` fails on M040. |
| Mutants M025 and M026 | Reported as `line-gone` and not run. Their line of `hf_sched_issue.sv` moved and now occurs seven times, so the run cannot place them. |
| CI time | The last CI run of the previous flow took 3,338 s, mostly in the two top-level builds and one mutant's equivalence proof. `make ci` now runs its stages side by side under one make job server and reuses C++ objects through ccache, which brings most mutant runs down to 17 to 80 s. Its total on a quiet eight-core machine and on two cores has not been measured yet (see Continuous integration in `doc/verification.rst`). |
| Murphi models | Cut to fit five minutes. Tag generations and port reset are in neither model (see `doc/models.rst`). |
