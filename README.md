# Choibalsan-LSQ

Choibalsan-LSQ is the load-store queue and memory-disambiguation unit of a 64-bit RISC-V out-of-order core for a multi-core server part. It holds 96 loads, 64 stores and a 16-entry committed store buffer, runs two load pipes and one store-address pipe, and keeps RVWMO ordering. The RTL is Verilog-2005 with the module prefix `chl_`, and the testbench is module-based SystemVerilog.

The repository also holds `chl_l1d`, the non-blocking L1 data cache that serves the LSQ's L1D ports as the interface specification defines them and keeps its lines coherent with the L2 through MESI on a port with seven channels (acquire, grant, GrantAck, snoop, snoop response, writeback, WbAck).

```
              dispatch / ROB                    address generation
     dp_* cm_* fl_* rob_head  wb*_ cpl*_ fr_*    la0_  la1_  sa_  sd_
        |       |                 ^                |     |     |    |
   +----v-------v-----+           |          +-----v-+ +-v-----+   |
   |    chl_alloc     |           |          | load  | | load  |   |
   | heads, tails,    |           +----------+ pipe 0| | pipe 1|   |
   | snapshot masks   |                      | S0-S4 | | S0-S4 |   |
   +---+----------+---+                      +-+-+-+-+ +-+-+-+-+   |
       |          |        search, read        | | |     | | |     |
   +---v------+ +-v----------------------------v-+-------v-+ |  +--v-----+
   |  chl_lq  | |            chl_sq (64 entries)   |         |  |        |
   | 96 loads | |  CAM, youngest-older select      <---------+--+ A0     |
   +---+------+ +--------------+-------------------+            +--------+
       | waits                 | head window
   +---v-------+         +-----v---------------+  +------------+  +----------+
   | chl_replay|         | chl_sb              |  | chl_atomic |  | chl_regs |
   | wake-up,  |         | commit, 16-entry    |  | LR, SC,    |  | control, |
   | reissue   |         | buffer, coalescing, |  | AMOs and   |  | counters |
   +-----------+         | two lanes           |  | fences     |  +----------+
   +-----------+         +-----+---------------+  +-----+------+
   | chl_mdp   |               |                        |
   | store sets|               |                        |
   +-----------+               |                        |
            L1D: l1ld0_ l1ld1_ l1fill_ l1st0_ l1st1_      l1at_     coherence: coh_
```

## Features

Of the LSQ, working and tested at the top level:

- in-order allocation of up to two loads and two SQ ops a cycle, ROB positions with wrap bit, snapshot masks split at each load's own SQ position, one-cycle tail rollback after a flush;
- single-cycle search of the store queue and the store buffer with youngest-older select, and forwarding when one store covers every byte of a load;
- speculative loads past older unknown store addresses (CTRL.CONSERVATIVE = 0, the reset value) or conservative waiting (1);
- the store address pipe with the reverse search of the load queue and a held flush request for the oldest violating load;
- marking of performed loads by invalidations and evictions, the same-address load-load check, and the acquire check of fences, LR and aq atomics;
- level-based waits for store data, commit, drain, older addresses, fills, missing MSHRs and predicted stores, and oldest-first reissue of two loads a cycle;
- the store-set predictor (`MDP_EN`), with its table behind the RAM wrapper, training on every store-load violation, the periodic clear and CTRL.MDP_DISABLE;
- LR, SC, AMOs, FENCE and FENCE.TSO at the queue heads through the L1D atomic port, with their results on the completion port;
- line-crossing and page-crossing loads and stores, with the second page number from address generation;
- commit of two loads and two stores a cycle into the store buffer, coalescing of stores to one doubleword (`SB_COALESCE`, CTRL.COALESCE_DISABLE), and in-order drain through two L1D store lanes;
- the register block and its C header `sw/chl_lsq_regs.h`.

Every shipped build (the four combinations of `MDP_EN` and `SB_COALESCE`, and the reduced size) is linted and runs tests.

### L1 data cache

```
     l1ld0_  l1ld1_   l1fill_  coh_     l1st0_ l1st1_      l1at_           reg_
        |       |        ^       ^          |     |           |              |
   +----v-------v----+   |       |     +----v-----v----+  +----v-------+  +---v-----------+
   | chl_l1d_ldpipe  |   |       |     | chl_l1d_store |  | chl_l1d_   |  | chl_l1d_regs  |
   | x2, C1 to C3    |   |       |     | lane results, |  | atomic     |  | LR_HOLD, log, |
   +--+------+----+--+   |       |     | readies       |  | ALU, resv. |  | counters      |
      |      |    |      |       |     +--+-------+----+  +-----+------+  +---------------+
   +--v----+ | +--v------+-------+---------v--+    |             |
   | tags  | | | chl_l1d_maint: MA, M0 to M2,  <----+-------------+
   | x3    <-+-+ writeback buffer, responses  |    |
   | ports | | +--+--------+--------+---------+    |
   +-------+ |    |        |        |         +----v---------+
   +---------v----v--+  +--v--------v-----+   | chl_l1d_mshr |
   | chl_l1d_data    |  | gnt_ snp_ gack_  |   | 16 entries   |
   | 8 banks, 32     |  | srsp_ wb_ wback_ |   | acq_         |
   | register files  |  +------------------+   +--------------+
   +-----------------+
```

Of the cache, working and tested at its own top level (`dv/cache`):

- 64 sets of 8 ways of 64-byte lines, tags and MESI states in flops, tree pseudo-LRU, eight banks of doublewords behind the RAM wrapper with byte write enables (four register-file macros each at full size);
- two load pipes with a response exactly two cycles after the request, pipe 0 winning a shared bank, and refusals decided from the addresses and registers only;
- 16 MSHRs with merging, two misses of one line sharing one, error records, the acquire channel oldest first, and acquires held behind a writeback of their line;
- the two store lanes with registered readies, one lookup result per lane position, GetM for lines absent or in S, and drops on error records;
- the maintenance pipeline for grants, snoops and atomic steps, with silent eviction of S, PutM and PutE through two writeback entries, snoops answered from the writeback buffer, coherence notices to the LSQ, and the LR and grant holds of snoops, behind which the store lane or atomic step that waited on a GetM grant gets its turn unless both waited on one grant, which the LSQ never causes (see the known issues);
- LR, SC and every AMO at 32 and 64 bits;
- the register block and its C header `sw/chl_l1d_regs.h`.

The full and the small size (4 sets, 2 ways, 4 MSHRs, 1 writeback entry) are linted and run tests. The LSQ does not run on the cache yet: the subsystem and two-hart testbenches are not built (see the known issues). [The known issues](doc/known_issues.rst) list the checks that do not run yet and the targets that are not measured.

## Documents

| Document | Contents |
|---|---|
| [doc/interface.rst](doc/interface.rst) | ports, encodings, timing, outcomes, ordering, reset, register map |
| [doc/architecture.rst](doc/architecture.rst) | units, pipelines, waits, commit, flush |
| [doc/verification.rst](doc/verification.rst) | testbench, reference model, test plan |
| [doc/design_review.rst](doc/design_review.rst) | review cases and the tests that cover them |
| [doc/protocol_model.rst](doc/protocol_model.rst) | model checking of the ordering and replay protocol |
| [doc/known_issues.rst](doc/known_issues.rst) | failing tests, weaknesses of the tests, checks not run, targets not met or not measured |
| [tools/README.rst](tools/README.rst) | the tools behind each make target |

## Building and testing

```
make lint test elab coverage formal mutants
```

This is the command that CI runs, and `.ci/run` prints the time of each target at its end. A run of `.ci/run` on a clean clone of this version with an empty HOME, on eight cores that ran nothing else, took lint 48 s, test 920 s (600 runs: 598 passed and the two runs of the known failure `throughput` failed as listed), elab 1 s, coverage 8 s, formal 120 s and mutants 10 s (45 killed, m15 of the LSQ waived as before), about 19 minutes in all. In that run `make coverage` gave the cache 663 of 667 line points (99.4%) and 300 of 300 branch points, with no exclusion, and 45 of 45 cover points hit. The four missed line points are arms of the atomic unit that no legal request reaches (see the known issues). On two cores of a machine that ran other work on its other cores, a run of `.ci/run` on a clean clone of the present RTL and tests passed in about 40 minutes: lint 21 s, test 2,068 s (most of it the Verilator builds with an empty compiler cache), elab 1 s, coverage 13 s, formal 218 s and mutants 54 s.

| Target | What it runs |
|---|---|
| `make lint` | Verilator and slang lint of every shipped build of the LSQ and of the cache (full and small), and the format check of `rtl/` |
| `make test` | every line of the test lists of the LSQ, of the cache and of the unit testbenches of the SQ and the atomic unit in both simulators, each build compiled once in each, with a coverage file from every Verilator run |
| `make elab` | the elaboration check of the full LSQ and of the full cache: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage and the hits of the cover points of each block (the LSQ and the cache), merged from the coverage files that `make test` left |
| `make formal` | every proof task of the formal section of [doc/verification.rst](doc/verification.rst) in parallel, passing only when each ends with PASS |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of `rtl/` and run in the simulator against its named test |

These targets run outside CI:

| Target | What it runs |
|---|---|
| `make model` | the protocol models |
| `make synth` | synthesis of the full design with its timing reports |
| `make synth-l1d` | synthesis of the L1 data cache at its default size with its timing reports |
| `make pnr` | synthesis and layout of the layout build (the reduced queues with the full 1,024-entry predictor table in four register-file macros), the equivalence check of the routed netlist and `smoke` on the synthesized netlist |

## Measured results

The LSQ's latency and throughput figures are printed by the tests of `make test` with the testbench's L1D model, the cache's by the tests of its own testbench (the test is named beside each), and the clock figures by `make synth`, `make synth-l1d` and `make pnr`.

| Figure | Target | Measured | Make target, test |
|---|---|---|---|
| load-to-use, L1 hit | 4 cycles | 4 cycles | `make test`, `latency_hit` |
| load-to-use, full forward | 4 cycles | 4 cycles | `make test`, `latency_forward` |
| load-to-use, line-crossing load | 5 cycles | 5 cycles | `make test`, `latency_line_crossing` |
| issue after store data arrives, one waiting load | 2 cycles | 2 cycles (S1 in M+2, writeback in M+5) | `make test`, `latency_data_wake` |
| issue after store data, eight loads on one store | | 2, 2, 3, 3, 4, 4, 5, 5 cycles | `make test`, `latency_contended` |
| flush request after a store address resolves past a performed younger load | 3 cycles | 3 cycles | `make test`, `latency_flush_request` |
| two-load, one-store issue slots, 100,000 random non-aliasing ops, all-hit L1D that keeps its bank rule, speculative | 95% | missed: 93.89% (35,504 cycles, 4,339 bank refusals), and 93.60% to 93.89% over seeds 1 to 8 in runs of the same test outside the list (see the known issues) | `make test`, `throughput` |
| violations per 1,000 iterations of an aliasing loop, counted over 20,000 iterations after the first 1,000 | below 1 | 0 in both simulators | `make test`, `mdp_loop` |
| violations per 1,000 iterations of the same loop with CTRL.MDP_DISABLE set | | 1,114.5 in both simulators, 2,229 over 2,000 iterations (a replaced request counts for both loads) | `make test`, `mdp_loop` |
| line and branch coverage of the LSQ's RTL (`rtl/chl_lsq.f`) over the top-level list, all shipped builds | 90% of lines, 90% of branches | 100% of lines (1,164 of 1,164 line points) and 100% of branches (478 of 478), with no exclusion, and 63 of 63 cover points hit | `make coverage` |
| clock after layout, layout build, ASAP7 WC corner | 400 MHz | met, setup slack +21 ps (an L1D-facing output against its 150 ps launch budget, the other paths +202 ps or more) and hold slack +55 ps, with extracted wires and a propagated clock | `make pnr` |
| clock after layout, layout build, ASAP7 BC corner | 400 MHz | met, setup slack +92 ps (the launch budget) and hold slack +22 ps | `make pnr` |
| router violations and unrouted nets, layout build | 0 and 0 | 0 and 0 (of 91,976 signal nets) | `make pnr` |
| routed netlist of the layout build against its RTL | equal | proved equal (exit status 0), with the four macros compared at their pins | `make pnr` |
| cells and area, layout build | | 93,792 cells and 4 macros, 13,058 um2 (1,124 um2 of macros) in a core of 22,504 um2, 2.3 minutes of layout steps on 3 threads, 3.4 minutes for the whole of `make pnr` | `make pnr` |
| valid and ready outputs known after reset, synthesized netlist of the layout build from unknown state | every cycle | every cycle of `smoke` (306 cycles), which passes | `make pnr`, `smoke` |
| clock, full size, ASAP7 slow corner | 400 MHz | missed in static timing before repair with -21 ps after the 50 ps setup margin and 191 failing endpoints, all from the input `dp_sq1_rob`, which synthesis leaves unbuffered, with +30 ps between registers, and by 36 ps in the synthesis estimate of the layout; not measured after layout (see the known issues) | `make synth` |
| load response of the cache | two cycles after the request | two cycles after each of 5,521 accepted requests (5,470 hits and 51 misses, with 480 refusals) | `make test`, `lat_load_response` |
| load hits of the cache on different banks | two a cycle | two in each of 200 cycles | `make test`, `bw_load_hits` |
| store lanes of the cache, lines held exclusively | one doubleword a cycle | 256 doublewords in 255 cycles | `make test`, `review_l5_store_bandwidth` |
| misses outstanding in the cache | 16 | 16 with distinct tags, the next miss answered with no MSHR free | `make test`, `lat_misses_outstanding` |
| GetS after the load's response | no later than 2 cycles | 1 cycle (cycle N+3 for a request in N) | `make test`, `lat_gets` |
| fill port after a grant with a clean victim | no later than 3 cycles | 3 cycles | `make test`, `lat_fill` |
| snoop response after the snoop, outside an LR hold | no later than 4 cycles | 4 cycles | `make test`, `lat_snoop` |
| clock, L1 data cache at full size, ASAP7 slow corner | 400 MHz | missed in static timing before repair with -46 ps after the 50 ps setup margin and 12 failing endpoints (MSHR age bits, and the load-port readies at -37 ps), and by 146 ps in the synthesis estimate of the layout; not laid out (see the known issues) | `make synth-l1d` |

## Release

This is release 1.0. It passes lint, test, elab, coverage, formal and mutants, the six targets of CI, and every step of `make pnr`: layout with every net routed, no router violation and no negative setup or hold slack at the WC and BC corners, the routed netlist proved equal to its RTL, and `smoke` on the synthesized netlist. No known issue is a data corruption or a hang. The figures of the release are those of the measured results above, each with the make target that measured it. Two targets are missed: target 3, whose expected share of issue slots under the interface's L1D bank rule is below 95%, and 400 MHz at full size in synthesis before repair (see the known issues). The L1D-facing outputs are timed against a launch budget of 150 ps from their register clock pins, and the cache's constraints time these nets from 180 ps, that budget and 30 ps of wire.

The release is of the LSQ. The L1 data cache is not part of it and has open items in the known issues.

The layout build that `make pnr` lays out has 16 LQ entries, 8 SQ entries, 4 store buffer entries and the full 1,024-entry predictor table in four register-file macros. The full size (96 LQ, 64 SQ and 16 store buffer entries) is synthesized and timed by `make synth` and is not laid out.

## Tools

The simulator, synthesis, router and equivalence checker are named only in [tools/](tools/README.rst), with their versions and the step each one runs. Lint uses Verilator and slang, and the protocol models (`make model`) need Debian's `rumur`. The reference-simulator traces in `dv/tests/cases/spike/` were made by `dv/spike/run.sh`, which needs Debian's `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf` and `device-tree-compiler` and installs Spike from the PyPI package `spike` (0.0.5.dev20), because Spike itself is not a Debian package. The package carries the Spike program and its commit log.
