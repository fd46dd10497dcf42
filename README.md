# Hoarfrost-PMC

Hoarfrost-PMC is a pooled-memory controller. It serves eight credit-based
host ports across eight AXI4 DDR5 subchannel ports, maps 2 TB of device
memory to hosts in 256 MB extents and protects every 64 B line with an
RS(80,64) code whose symbols are laid out so that a whole failed x4 device
can be corrected. It is written in SystemVerilog for one clock of 425 MHz on
ASAP7.

This README describes release 1.0, which software reads in `BUILD[31:28]` and
`BUILD[27:24]` (`HF_PMC_VERSION_MAJOR` and `HF_PMC_VERSION_MINOR` in the
register header).

```
 host h (x8)                                                       subchannel s (x8)
 req -> host port -> decode -> firewall+alloc -> queue[h] -> scheduler s -> ECC encode -> AXI AW/W
            |                       |                                  +-------------------> AXI AR
       port reset,           tracker (entries, 64 KB write buffer)
       fatal state           pool map, extent manager
 rsp <- host port <- response switch <- return buffer s <- check, corrector s <------------ AXI R
                                      <- completions s  <---------------------------------- AXI B
                                         merge s (partial writes) -> scheduler s
 APB <-> register block          error manager (counts, failed devices, poison list, events) -> MSI
```

## Features

| Feature | State |
|---|---|
| Host ports: request and response credits, 256-entry tag table with 5-bit generations, opcode and mask checks, poison in and out, per-request timeout, fatal state on protocol errors | built |
| Port reset in abort and drain mode from `host_port_rst_i` (registered at the port, so it takes effect one cycle after it rises) or `HOST_CTRL`, and retirement of the fatal state: queued descriptors removed at the scheduler heads, responses of issued commands dropped, plain reads of the port skip the corrector, tag generations stepped, fresh credits once the last old response has come back | built |
| Address decode: eight windows per host, 1-, 2-, 4- or 8-way interleave at 256 B or 4 KB | built |
| Pool map with an 8,192-entry extent table and the static partition loaded after reset | built |
| Extent manager: add, read-only share and release through `EXT_CMD`, revoke of requests between permission read and allocation, release snapshot drained by completed memory accesses, release timeout naming the holding hosts, and a retried release of a timed-out extent that completes once its holders have drained | built (left out of the minimal build) |
| Firewall: per-host permission copies, ownership and write checks, error response without data, violation records to the error manager | built |
| Tracker: 1,024 entries in eight banks, 32 reserved and at most 256 per host, 64 KB write buffer in SRAM macros, an entry freed as soon as its memory access is complete | built |
| Scheduler: eight host queues, weighted round robin by QoS class, line-order check against every busy context, pending list, per-host context caps, and a share of the contexts that keeps 8 read and 4 write contexts of every subchannel for each host and gives a host more only while the block holds a response credit of it, as the firewall does with requests beyond the 32 reserved; a write context is freed at its B and the completion waits in its host's own completion queue, so hosts that take no responses hold no write context or tracker entry (the read case that remains is a known issue) | built |
| RS(80,64) encoder and fast check, poison marking, normal, degraded and spared layouts | built |
| Corrector in every subchannel: syndromes, four inversion-free Berlekamp-Massey units, Chien search at 20 positions a cycle with Forney beside it, erasure mode for a failed device, one line every 4 cycles, responses still in R arrival order | built |
| Read-modify-write for byte-masked writes, merging the corrected old line | built |
| Return buffers with in-order release and a response switch (one iSLIP iteration) | built |
| Error manager: per-device counts and leaky buckets in SRAM, each detection of an error counted once (a demand scrub's record adds nothing), failed-device marking that switches the rank to erasure mode, 256-entry poison list, 64-record event queue with an overflow record, MSI | built |
| Register block: APB3 without wait states, shadow and active copy of every setting with one atomic commit, status, counters, event queue and poison list, error injection into the encoded line of chosen writes | built |
| C register header `sw/include/hf_pmc_regs.h` with offsets, fields and reset values | built, read by the top-level testbench for every register access |
| Patrol and demand scrubber: a patrol pointer per subchannel, an 8-line demand queue fed by corrected, uncorrectable and AXI-error host reads, write-back of corrected lines and poison marking of uncorrectable ones under the line lock | built (left out of the minimal build) |
| Sparing engine: re-encodes a marked rank up to `SPARE_LIMIT` in the spared layout while it stays online, eight lines in flight, a watermark and a window of published lines above it (`SPARE_MARK`, `RANK_STATE[23:16]`) that give every line the layout it is stored in, up to `SPARE_RETRY` retries of a failed write-back, a stop that waits for every line in flight and keeps every published line, and a restart of stopped ranks through `SPARE_CTRL` that skips published lines | built (left out of the minimal build) |
| Background port on every subchannel: scrub and sparing sequences as write-class sequences from reserved contexts (ARID 120 to 127, AWID 56 to 63, never used by host traffic), parked and served like partial writes so a hot line cannot starve them | built |
| Inline encryption with key IDs | in progress and not in the block (`EncryptEn` is 0 in both shipped builds): specified in `doc/interface.rst` (Inline encryption); built and unit-tested but not yet connected are the AES-128 pipelines (`hf_aes_enc`, `hf_aes_dec`), the XTS tweak engine and line encryptor (`hf_xts_tweak`, `hf_xts_enc`), the XTS decryptor (`hf_xts_dec`), the key store (`hf_key_store`) and the key manager (`hf_key_mgr`, with a formal proof of the key-change rule); the reference model holds keys, key commands and ciphertext memory, checked at C level only |

Two builds ship, selected at compile time through the configuration struct
`hf_pkg::hf_cfg_t`. The default build has every unit. The minimal build
(define `HF_BUILD_MINIMAL`) leaves the extent manager and its table, the
scrubber and the sparing engine out, so partitions stay as loaded at reset and
a failed rank stays in the degraded layout, and their registers answer with
PSLVERR. Both builds have the same ports.

## Running

```
make ci           # lint, elab, test, coverage, formal and mutants-ci, as run by .ci/run
make lint         # Verilator -Wall and slang on the default and minimal builds, the AES pipelines, the XTS units and the key units
make elab         # Yosys elaboration: no latches, loops, undriven or multiply driven nets
make test         # every unit target and make test-top, whose tests write the coverage data
make test-ecc     # one unit target (doc/verification.rst, Unit testbenches)
make test-aes     # AES pipelines against the reference model, and the model's known answers
make test-xts-wr  # XTS tweak engine and line encryptor against the reference model and IEEE 1619 vectors
make test-xts-dec # XTS decryptor against the reference model and IEEE 1619 vectors
make test-keys    # key store and key manager against models of the specification
make test-top     # top-level tests of both builds (doc/verification.rst, Running the tests)
make coverage     # line, branch and cover point report of the last make test-top
make formal       # SymbiYosys proofs at small sizes, one with make formal-NAME
make mutants      # every mutant row with its baselines (make ci runs them as mutants-ci)
make eqv-host-tags # eqy proof that the tag table split left the host port unchanged (outside CI, needs the full history)
make model        # Murphi models under Rumur (outside CI)
make synth        # per-unit synthesis and timing on ASAP7 (outside CI)
make synth-kinds  # generic cells of each slice by kind (outside CI)
make pnr-check    # lint and elaboration of the two-host, two-subchannel build and its layout tops
make pnr PNR_TOP=hf_pnr_sched_select   # layout of one layout top (outside CI)
make pnr-report   # sign-off table of every layout top (outside CI)
make test-top-pnr # top-level tests on the RTL of the two-host, two-subchannel build (outside CI)
make gate-cells   # proofs of the netlist's cell kinds in their gate-level form (outside CI)
make gate-test    # top-level tests marked gate on the synthesized netlist of that build (outside CI)
make gate-xreset  # X-start reset check of the synthesized netlist in Icarus (outside CI)
make ecc-vectors  # regenerate the committed ECC test vectors
make xts-vectors  # regenerate the committed AES and XTS test vectors (needs the Python package cryptography)
```

A plain `make` runs `lint`, `elab` and `test`, which is most of the CI run.
`JOBS` sets the compile jobs of one target (4 by default), so on a shared
machine you can run, for example, `make JOBS=2 test-ecc` and `make -j2
formal`. `make model` checks with four threads whatever `JOBS` says, and
`MODEL_THREADS` sets another count (`make MODEL_THREADS=2 model`).
`make coverage` reads the data of the last `make test-top` and builds
nothing, so it fails until the top-level tests have run.
`make pnr-report` fails while a top has no layout and names those tops, and
`make gate-cells`, `make gate-test` and `make gate-xreset` fail until `make
synth` has written the netlist of the two-host, two-subchannel build.

The times below were taken on a shared eight-core machine and grow with its
load.

| Target | Time |
|---|---|
| `make lint` | about 75 s for both builds |
| `make elab` | about 2 minutes and 4 GB of memory per build |
| `make pnr-check` | about a minute |
| `make -j2 formal` | about 4 minutes, the tag proof the longest at 198 s (`doc/verification.rst`, Formal proofs) |
| `make model` | about 2.5 minutes with four threads, 126 s of it checking `hf_pipeline`, and 288 s with one thread (`doc/models.rst`, Results); each model is stopped at 5 minutes |
| `make test-ecc` | about 30 s |
| `make ecc-vectors` | about 30 s |
| `make ci` | 1,047 s (17 minutes, 7,745 processor s) on eight cores with a warm object cache on the present tree, not yet timed on two cores; 1,410 s on eight cores with an empty cache and 3,903 s (65 minutes) on two cores with a warm cache on earlier trees (`doc/verification.rst`, CI time) |
| `make test-top` | 589 s and 469 s for the default and minimal builds as stages of the cold eight-core CI run, 36 processor minutes with their builds |
| `make mutants` | not timed on this release, and its CI stage `mutants-ci`, which skips the baselines, took 831 s on eight cores with an empty object cache |
| `make synth` | 31 minutes with `SYNTH_JOBS=2` on the release RTL, the two-host, two-subchannel build the longest unit; each unit is stopped after 45 minutes (`SYNTH_TIMEOUT`) |
| `make pnr` | minutes to hours for one top (`hf_pnr_host_stamp`, 28,987 cells, took 44 minutes), with 6 to over 24 GB in detailed routing (`doc/synthesis.rst`, Layout tops) |
| `make test-top-pnr` | about 3 minutes with its build, on four cores |
| `make gate-xreset` | 21 minutes on the 773,857-cell netlist of the release RTL, beside `make gate-test` (12.4 GB in the compile on an earlier netlist) |
| `make gate-cells` | about 10 s for the 41 cell kinds of the 773,857-cell netlist |
| `make gate-test` | 20 minutes on the 773,857-cell netlist with `JOBS=3 GATE_RUN_JOBS=3`: 7 to verilate (up to 6.8 GB on an earlier netlist), 8 to compile, under 3 for its 51 tests |

CI runs `.ci/run`, which installs GNU make, gcc, g++, Python 3 and ccache
with `apt-get` when they are missing (this needs root) and then calls `make
ci`. It stops if any of the other CI tools is missing: Verilator 5.052 with
`verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with yices
and abc, and eqy. You install these yourself, because Debian 13 has no
slang, SymbiYosys or eqy, and its Verilator and Yosys are older. The script
keeps the object cache in `/var/cache/hf-pmc/ccache`, which must be
writable, unless `HF_CI_CCACHE_DIR` names another folder. Outside CI you also
need the OpenROAD flow scripts with OpenROAD (`FLOW_HOME` set to their `flow`
folder), OpenSTA, Icarus Verilog and Rumur (the Debian package `rumur`).
Regenerating the ECC vectors needs the Python packages galois and reedsolo.
Debian's own Python refuses a plain `pip install`, so you install them into a
virtual environment and give its interpreter to make (`make
PYTHON=ENV/bin/python3 ecc-vectors`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, eight hosts, random 64 B lines, 2:1 read:write, 80-cycle memory read latency, 20,000 cycles after warm-up | at least 0.85 of line rate | 0.906 AXI commands per cycle per port | `make test-top` (throughput) |
| The same with one device returning garbage in one rank of every subchannel | 0.85, as planned | 0.875, 26,127 of 104,158 reads corrected | `make test-top` (throughput_dead) |
| Unloaded read with a zero remainder, accept to first response beat, memory time excluded | at most 20 cycles | 19 cycles | `make test-top` (latency) |
| Cycles added to a corrected read at an unloaded port | at most 48 cycles | 29 cycles | `make test-top` (corr_latency) |
| Corrector latency, input handshake to output valid | at most 48 cycles | 29 (normal layout) and 22 (erasure) at one line every 4 cycles, 44 with lines offered every cycle | `make test-corr` |
| Corrector accept rate with lines offered every cycle | at least one line every 4 cycles | 0.250 lines per cycle | `make test-corr` |
| Every single-device error pattern corrected | all | every single-symbol error at all 80 positions, 10,000 patterns of 1 to 8 symbols per device, and every failed device in erasure mode with up to 4 more errors, against the C codec | `make test-corr` |
| Two-device miscorrections against theory, 500,000 trials each | agreement within statistics | normal layout 0 (0.0008 expected), failed device plus one garbled device 120 (117.9 expected) | `make test-corr` |
| Responses per cycle of hosts 1 to 7 while host 0 withholds its response credits | no more than 10% below the run without host 0 | 5.89 without, 6.26 with | `make test-top` (withhold) |
| Responses per cycle of the other hosts while three or four hosts take no responses (writes / reads / mixed / three silent hosts beside five writers) | no more than 10% below the run with the silent hosts idle | 2.028 to 2.000 / 2.042 to 1.994 / 1.999 to 1.985 / 2.494 to 2.500 | `make test-top` (silent_wr, silent_rd, silent_mix, silent_three) |
| Responses per cycle of the other hosts while three or four hosts take no responses, with an 80-cycle memory and every host issuing on each request credit (four silent readers / writers, three silent readers / writers) | no more than 10% below the run with the silent hosts idle | 3.890 to 3.848 / 3.313 to 3.367 / 4.789 to 4.739 / 3.616 to 3.649 | `make test-top` (silent_rd_busy, silent_wr_busy, silent_three_rd_busy, silent_three_wr_busy) |
| The same load with the silent hosts on one subchannel (readers / writers), mixed traffic, silent partial writes beside readers / writers, and seven silent hosts beside one reader / writer | no more than 10% below the run with the silent hosts idle | 3.875 to 3.772 / 3.291 to 3.254, 3.893 to 3.853, 3.856 to 3.784 / 3.278 to 3.272, 1.000 to 1.000 / 1.000 to 1.000 | `make test-top` (silent_one_rd_busy, silent_one_wr_busy, silent_mix_busy, silent_ptl_rd_busy, silent_ptl_wr_busy, silent_seven_rd_busy, silent_seven_wr_busy) |
| The same load beside hosts that stop giving credits after the block holds 32 of them: one host beside seven writers (two seeds), three and four hosts beside writers, four beside readers | no more than 10% below the run with those hosts idle | 4.281 to 4.266 and 4.332 to 4.296 / 3.630 to 3.604 / 3.283 to 3.297 / 3.852 to 3.766 | `make test-top` (silent_first_wr_busy, silent_first_three_wr_busy, silent_first_four_wr_busy, silent_first_four_rd_busy) |
| The same after 1,000 cycles of taking their responses: four hosts beside writers / readers / mixed hosts, seven hosts beside one writer / one reader (two seeds) | no more than 10% below the run with those hosts idle | 3.297 to 3.243 / 3.859 to 3.783 / 3.846 to 3.834 / 0.994 to 1.000 / 1.000 to 0.993 and 1.000 to 0.956 | `make test-top` (silent_late_four_wr_busy, silent_late_four_rd_busy, silent_late_four_mix_busy, silent_late_seven_wr_busy, silent_late_seven_rd_busy) |
| Four hosts that fill the block behind a 600-cycle memory while it holds their credits (193 to 234 requests out each) and then give none, beside four readers / four mixed hosts | no more than 10% below the run with those hosts idle | 3.819 to 2.626 (31.2% lower, missed, known issue) / 3.886 to 3.709 (4.6%) | `make test-top` (silent_fill_four_rd_busy, silent_fill_four_mix_busy) |
| Every response delivered and no context lost with `CTX_CAP` above its reset value, and the most contexts one host holds on a subchannel | every response answered, at most the share of the interface specification (60 and 28) | every response checked, 60 read and 28 write contexts at once after each round; one host that issues its whole share while the block holds its credits and then spends them elsewhere holds exactly 60 reads and 28 writes with every line or B returned and none sent, which fills its ready list and completion queue, and takes no more | `make test-top` (ctx_cap_max, ctx_cap_all, ctx_held) |
| Port reset under full traffic, request to done, abort mode / drain mode / lowest-weight host in drain mode with a garbled device | at most 2,048 cycles | 303 / 268 / 188 cycles | `make test-top` (prst_target_abort, prst_target_drain, prst_target_low) |
| Other hosts' responses per cycle in the same window, with the reset against without it | at most 10% lower | 0.5%, 1.6% and 1.0% higher | `make test-top` (prst_target_abort, prst_target_drain, prst_target_low) |
| Port reset while 200 of the port's reads wait behind the corrector | at most 2,048 cycles | 365 cycles for 229 reads | `make test-top` (prst_corrector) |
| Sparing rate, 256 lines with 40-cycle sequences / 1,024 lines of a rank with a dead device and 80-cycle reads | one line every 4 cycles (0.25 lines a cycle) | 0.181 / 0.054 lines a cycle, limited by the 8 lines in flight (known issue) | `make test-sparing` / `make test-top` (spare_rate) |
| Line and branch coverage of `rtl/` from the top-level tests | at least 90% each, every cover point hit | default 98.4% / 98.0%, minimal 98.0% / 94.8%; 160 of 169 cover points hit, 6 listed as known misses, 3 replaced by assertions that their queues never fill | `make coverage` |
| Formal proofs (order, layout, tracker, ownership, progress, tags, reset, keys) | every property proved | 8 of 8 proved in the CI run; `make formal-layout` alone in about 13 s | `make formal-NAME` each, `make -j2 formal` |
| Gate level: the synthesized two-host, two-subchannel netlist passes a top-level test and leaves reset from X with every control output known | pass | 50 of 51 gate tests pass (`throughput` at 0.766 is the known issue of the 128-entry tracker), 84,044 output checks after reset all known | `make gate-test`, `make gate-xreset` |
| Mutants: one-line RTL faults, each killed or proved equivalent, at most two waived | every row | 60 killed, 8 proved equivalent by eqy, M002 and M040 waived without a proof, of 70 rows, in both CI runs of the present tree; the seven hand-written rows (M073, M077 to M082, deliberate test bugs in the rules that keep waiting work from holding shared contexts and entries) are among the killed (`doc/mutants.rst`, Outcomes) | `make mutants-ci` |
| CI run, `.ci/run` from a clean clone | within 100 minutes on two cores, about 30 minutes aimed at on eight | 4,794 s (80 minutes, 9,359 processor s) on two cores with the object cache warm from an eight-core run of the same code, which took 2,637 s (44 minutes, missing the aim) with a new cache and layout runs beside it; only the README and documents changed since | `.ci/run` |
| Layout of the two-host, two-subchannel build at 2,353 ps, WC and BC, minimum port delays at the earliest arrival of a neighbour | every top routed, no DRC, no negative slack | 27 of 32 layout tops pass with the present SDC and RTL, the largest `hf_pnr_sched_issue` (66,985 cells, +558.5 ps WC setup, +23.2 ps BC hold); after the frees at B and at completion `hf_pnr_sched_track` (+101.6 ps WC setup), `hf_pnr_rdbuf_wrec`, `hf_pnr_rdbuf_release`, `hf_pnr_firewall` (+1.8 ps BC hold) and `hf_pnr_host_contain` ran again and pass; the host port, the tracker and the AES decryptor miss for lack of memory in detailed routing, and the AES encryptor has not finished a run (known issue Layout) | `make pnr`, `make pnr-report` |
| Cells and slack per unit at 425 MHz on ASAP7, after buffering | slack at least 0 | all 26 units of the block have positive slack, the least +291 ps (the scheduler, measured again alone on the present RTL, as was the tracker at 225,672 cells and +787 ps); the `hf_host` slice (+716 ps), `hf_rdbuf` and `hf_subch` (269,712 cells) were measured before the frees at B and at completion, and the layout tops of their changed units pass (see Layout); the two-host, two-subchannel build 773,857 cells at +715 ps, all of the release RTL but the scheduler and the return buffer (see `doc/synthesis.rst`, Unit results); the AES pipelines of inline encryption, not yet in the block, meet it too (`hf_aes_enc` 45,685 cells at +428 ps, `hf_aes_dec` 48,402 cells at +233 ps, each run alone, see `doc/microarchitecture.rst`, AES pipelines) | `make synth`, `make build/synth/UNIT/buffered` for one unit |

## Layout

`make pnr` runs at two host ports and two subchannels. That build maps to 1,093,363 cells in the layout flow's own synthesis (measured
before the last RAM wrapper change), about 18 times what one layout run holds
on these machines (24 GB, whose detailed routing ran out of memory on the 94,872-cell host port). So `make pnr` lays it
out unit by unit, from one `config.mk` and one SDC (`syn/pnr`), with the 32
layout tops of `syn/pnr/tops.txt`, two of them the AES pipelines that the
block does not hold yet. The scheduler, the corrector and the return
buffer are laid out by their submodules, the scheduler's queues and arbiter
in one top and its line-order check and context tables in another. The host
port places its tag table (`hf_host_tags`, laid out first as a top of its
own) as a hard macro, and its other three submodules have tops of their own.
The tracker places its write buffer (`hf_pnr_trk_wbuf`) the same way.
The port budgets of
the SDC are taken from the clock at a flop of the unit. `doc/synthesis.rst`
(Layout) gives the tops, the settings and the results.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers, protocol, ordering and outcomes |
| `doc/microarchitecture.rst` | Units, their contracts and the stage budgets |
| `doc/ecc.rst` | The code, layouts, decoder and test vectors |
| `doc/verification.rst` | Testbenches, reference model, tests, coverage, formal proofs, CI and the limits of the checks |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/models.rst` | Murphi models |
| `doc/mutants.rst` | Mutant flow and results |
| `doc/synthesis.rst` | Synthesis, layout and gate-level checks |

## Known issues

| Item | Reason |
|---|---|
| Scrub checks near a marking | The model accounts for every scrub and sparing write on the ports, and every top-level test fails on one it cannot place. Until the ports show a device marking, though, it accepts a scrub with or without the normal layout's demand record, because the design may still read the rank in the normal layout, and a test that ends with a whole-rank sparing run going does not close its open reads (`doc/verification.rst`, Limits). |
| Requests at a port reset | The requirement that every accepted request gets exactly one response within its timeout holds until a port reset or a protocol error. Requests still outstanding then are retired without a response, and the host learns of them from the reset, whose tag generation step keeps an old response from ever matching a new request (`doc/interface.rst`, Port reset). |
| Demand scrub records | A demand scrub's record changes no count, bucket, line counter or event and only enters an uncorrectable or unreadable line in the poison list, so a line corrected by its host read and found uncorrectable by its demand scrub counts as corrected only, and such a record lost at a full error manager input queue loses its poison entry without an overflow count. A line corrected on the failed group alone adds to the counts on every read without an event, and the tests mark devices with a partial write because the demand scrub of the marking read can read in either layout (`doc/verification.rst`, Error manager tests). |
| Sparing rate | The engine keeps at most `SpareInFlight` (8) lines in flight, one window bit each, so it reaches 0.181 lines a cycle in the unit testbench and 0.054 at the top level, where a line takes about 139 cycles from read to OKAY, against one line every 4 cycles. The top level would need about 38 lines in flight and as many reserved write contexts (`doc/microarchitecture.rst`, Sparing engine). |
| Background slot | The scheduler of a subchannel holds one background request at a time, so a scrub parked on a hot line delays the sparing requests behind it until that line drains. A scrub of a line that sparing still holds locked ends at once without a write-back. |
| Size | The full-size sum of the slices and shared units is 3,112,817 cells (`make synth`) against the plan's 0.8 M, 2.2 M of it in the eight subchannel slices, with one corrector at 67,387 cells against the plan's 25,000. `doc/synthesis.rst` names the largest consumers and the proposed reductions, two of which are applied. |
| Layout | Of the 32 layout tops, 27 pass at the present budgets (30 ps minimum input delay, -20 ps minimum output delay) with no negative setup or hold slack at WC and BC and no DRC. `hf_pnr_host_port` (four runs), `hf_pnr_tracker` (three runs as one top) with its write buffer `hf_pnr_trk_wbuf` (one run) and `hf_pnr_aes_dec` (global routing only) missed at the earlier budgets because their detailed routing needs more than the machine's 24 GB, and have not run again, also not after their RTL changed with the frees at completion; spaced rail vias, which lower that memory, have not been tried on them. `hf_pnr_firewall` passes with its BC hold slack at +1.8 ps, below the 20 ps margin that hold repair aims at. `hf_pnr_aes_enc` (not yet in the block) has not finished a run at the present budgets. The own logic of the split parents (about 8,200 generic cells) lies in no top, and the RAM macros have one Liberty view for both corners (`doc/synthesis.rst`, Layout results). |
| Gate-level checks | On the netlist of the release RTL (773,857 cells, `make synth`), `make gate-xreset` passes and `make gate-test` passes but for its known failure. Yosys first proves the written form of each of the 41 cell kinds (39 combinational, one flop without and one with clear and preset) equal to the kind's cell model, with the clock edge, clear and preset compared, and five planted faults each failed that proof when it was set up. Of the 51 tests marked `gate`, 50 pass and `throughput` fails at 0.766 with the build's 128-entry tracker, its known issue (`doc/synthesis.rst`, Gate-level checks). |
| Tag table assertions | Since the tag table moved into `hf_host_tags`, three of the host port's assertions are stated across the module boundary and differ from before. `a_send_pending` also holds during a port reset, so it is stronger. `a_timeout_send_pending` is checked when a timed-out response leaves the queue, not on every cycle that the response waits at its head, so it is weaker. `a_open_held` reads the busy flags of the table by hierarchical name (`u_tags.tag_busy_q`). |
| Timing | Unit slacks are measured after buffering without placement or wires, so wire delay is left to the layout tops. |
| Error manager input queues | A record storm beyond one device update per cycle overflows the per-source input queues (four records per subchannel), and the lost events are counted in the overflow record but their counts and poison entries are lost. An uncorrectable line is one update, so only corrected lines that touch several devices can cause such a storm from one subchannel. |
| Bank conflicts | With every subchannel on one write buffer bank the round-robin wait reaches 7 cycles, not the single retry cycle the plan assumed. |
| Mutants | M002 and M040 are waived without a formal proof. Several rows are killed or proved only in a narrowed setting, and the stage misses the 3,500 processor seconds aimed at (`doc/mutants.rst`, Outcomes and Run time). |
| Formal proofs | The tag proof does not show that every busy tag is answered, and the port reset bound is proved relative to an assumed retirement time of the return path. The other proofs hold at small sizes and under stated assumptions on their inputs (`doc/verification.rst`, Formal proofs). |
| Hosts that stop giving credits | A write frees its write context at B and every request its tracker entry when its memory access completes, so finished work that waits for a host's credits holds neither. A read keeps its read context, which holds its data, until its response leaves, and a host takes more than its 8 kept read contexts of a subchannel while it is open. Hosts that stop giving credits with many reads in flight keep those read contexts: four hosts that fill the block behind a 600-cycle memory while it holds their credits cut four readers by 31.2% (`silent_fill_four_rd_busy`, listed, against 40.3% before the frees at B and at completion). Every other shape of the silent tests stays within 4.6%. A mend needs the data of such reads out of the shared contexts, for example by answering a closed host's reads beyond its kept contexts with a timeout and freeing their contexts, and was not attempted. |
| Hosts that take responses slowly | Hosts that give a response credit every few cycles cost the others more than their own share. A probe (`silent_probe`, seed 130, `+silent_mode=trickle`) with four such hosts beside four writers found the writers 5.2% slower at one credit every 16 cycles and 59.1% slower at one every 4 cycles (14.9% before write contexts were freed at B), and readers 12.9% and 34.1% slower (18.6% and 37.0% before). The response switch runs one iSLIP iteration and moves a return buffer's grant pointer only when its grant is accepted, so every return buffer whose pointer reaches a host with one credit grants to it, one grant is accepted and the others stay idle and keep their pointers there. Since completions no longer hold write contexts, such a host has completions waiting in nearly every subchannel, which exposes this. A switch that lets a host with one credit take grants from one chosen subchannel only brought the writers back to 1.7% in a trial, but cut one reader beside seven stopped readers by 25% (`silent_late_seven_rd_busy`, seed 143) and is not in the block. No test in the list covers slow hosts, and the interface's 10% figure is stated for hosts that grant no credits. |
| Late responses after a generation wrap | A tracker entry is freed when its memory access completes and can be taken again while its response is still out, so the tag table's comparison of the response's entry no longer tells a stale response from a live one. Only the tag's 5-bit generation does, which a stale response outlives only after 32 timeouts of one tag while it waits (`doc/microarchitecture.rst`, Tracker). |
| Proof stall in CI | One CI run failed because the tracker proof did not end within its 900 s limit, while it takes 2 to 16 s in every other run. The cause was not found. The proofs now run outside the make job server and early in the run, and the runner prints the processes still running when a limit passes (`doc/verification.rst`, CI time). |
| Coverage | Cover points missed in `make coverage` are listed with their reasons in `dv/cover/known_misses.txt`, which `make coverage` reports as KNOWN. Two of them, a host at 256 tracker entries and a full tag table, need 256 requests of one open host in the block, and the fill tests reach about 230. Three points of queues that cannot fill are excluded and replaced by assertions (`doc/verification.rst`, Coverage results). |
| Random test | `random_all` spaces its window commits and arms only repeating injections so that the model's predictions stay exact, and about a tenth of its reads are checked for status only (`doc/verification.rst`, Random test of every mechanism). |
| Sparing stop test | An extent has one writer, so in `spare_stop` one host writes the window lines while a window fills, the other hosts write them in turn while the rank is stopped, and all eight read them through a share during the restart (`doc/design_review.rst`, R3-1). |
| Window first subchannel | The block does not refuse a `WIN_CTRL` first subchannel that is not a multiple of the window's way count. It forms the subchannel with an OR, so two ways can then share a subchannel and two host lines one device line, while the reference model adds. No test covers such a window (`doc/interface.rst`, Address map and extents). |
| Port reset behind the corrector | `prst_corrector` raises the port reset once 200 of the port's reads are outstanding, and the port held 229 when the reset took effect. The other hosts issue in a quarter of the cycles, because every host holds only its share of a subchannel's contexts and the port would not otherwise reach 200 reads. The test does not count how many of them sit at the corrector at that moment (`doc/design_review.rst`, DR-5). |
| Murphi models | Cut to fit five minutes. Tag generations and port reset are in neither model (`doc/models.rst`). |
| AES pipelines | `hf_aes_enc` and `hf_aes_dec` meet the clock with a latency of 7 cycles (`hf_aes_pkg::AES_LATENCY`), so a keyed write whose tweak and data pass one pipeline each spends 14 cycles in them. They have 45,685 and 48,402 cells against the planned 36,000, and the layout flow's own synthesis maps `hf_aes_enc` to 80,433 cells. They are not yet in the block (`doc/microarchitecture.rst`, AES pipelines). |
| XTS units | Synthesized on the earlier five-stage AES pipelines and not since: `hf_xts_tweak` +2.6 ps, `hf_xts_enc` -95.4 ps (one key register feeds four pipelines), `hf_xts_dec` -270.7 ps. With seven-stage pipelines a clean keyed line reaches its slot 7 cycles after a key ID 0 line, about 26 cycles in all against the keyed read figure of 24, unless the integration saves two cycles (`doc/microarchitecture.rst`, XTS read path). |
