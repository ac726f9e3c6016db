# Scilla-HN

Scilla-HN is a directory home-node slice for a 32-agent coherent mesh. Each slice is home for a hashed sixteenth of physical memory. It keeps an inclusive snoop filter of every line its agents hold, serializes requests per line, snoops holders, reads and writes memory through an AXI4 master and grants lines to the agents. Software reaches it through APB. The RTL is Verilog-2005, with SystemVerilog only in the bound checkers and testbenches, and targets one 400 MHz clock on ASAP7.

```
 REQ in ──► sch_ingress ──► sch_pipe (S0..S4) ──► sch_trk ──► sch_egress ──► SNP / RSP / DAT out
 RSP in ──►  checks,           │   ▲     │          │   ▲         ▲
 DAT in ──►  retry list        ▼   │     ▼          ▼   │         │
 SNP in ─┐                  sch_sf   sch_snp ───── sch_dbuf ◄── sch_mem ◄──► AXI4 master
         │                  sch_sf_evict                          ▲
         └───────── (mirror role, not built yet) ─────────────────┘
                             sch_ras ◄──► APB, irq
```

The specification is in `doc/`: "Scilla-HN interface" (`doc/interface.rst`, everything seen at the ports and registers), "Scilla-HN architecture" (`doc/architecture.rst`), "Scilla-HN protocol models" (`doc/models.rst`), the design review (`doc/design_review.rst`) and the test plan (`doc/testplan.rst`). The C register header `sw/sch_regs.h` is generated from `rtl/include/sch_regs.vh` by `scripts/gen_regs_header.py`, and `make test` checks that it is current.

## Features

Built and tested in the minimal build (`MIRROR_EN=0 AMO_EN=0 DCT_EN=0`):

- Four credited fabric channels (REQ, SNP, RSP, DAT) with 52-bit addresses, 64-byte lines and a 256-bit data path, credits returned after reset and after the snoop filter clear walk
- Request checks that log a malformed request and answer it with an error response, the per-agent limit of 8 open requests, and a retry list that holds every request that finds no tracker, whole, and replays it on a tracker reservation, oldest first per agent and round robin over the agents, with Retry and RetryGrant left for refusals in the pipeline
- Five-stage request pipeline with same-line parking in arrival order, same-set forwarding, posted snoop filter writes and no replay
- 64 trackers with ack counters, owner-writeback capture, a parked-victim slot and a programmable progress timeout
- Snoop filter of 16 ways by `SF_SETS` sets (2,048 by default, 32,768 entries) with full sharer vectors, SECDED per entry, class-then-pseudo-LRU victim choice, taint after an uncorrectable error, and an 8-entry eviction buffer that back-invalidates a victim's holders
- RdShared, RdOwn, Upgrade, CleanEvict, VictimWB (clean and dirty, crossing a snoop), RdIO, WrIO (full and partial), CompAck closing every cacheable grant
- 64-line data buffer with byte-mask merge and per-line poison, AXI4 master with 32 reads and 16 writes open, same-line write order, poison on RUSER and error responses
- APB registers, error log, counters, interrupts and ECC injection

Built and tested in the default build besides, with `AMO_EN` and `DCT_EN`:

- Far atomics in the slice: the ten 64-bit operations in `sch_amo`, fed by the trackers through `sch_trk_amo` after every copy of the line is recalled, written back with the word's strobes, answered with AMO_RESP
- Direct transfer: RdShared and RdOwn that find another owner send it DgdFwd or InvFwd, and the owner sends the line to the requester

Specified and not built yet: mirroring into the partner slice (`sch_mout`, `sch_min`). `MIRROR_EN` is accepted by `sch_top` but changes nothing yet (see the known issues).

## Build and test

The CI command, which `.ci/run` calls after installing what is missing:

```
make -k lint elab mutants test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `sch_top` in each shipped build. Any warning fails. |
| `make elab` | The synthesis tool's elaboration check on each shipped build, which fails on a latch, a combinational loop, or an undriven or multiply driven net. |
| `make test` | Every unit test in `dv/unit/*/tests.txt` on the team simulator and the subset in `dv/verilator_tests.txt` on Verilator, then the top-level tests (`dv/top`) and the register header check. Prints `N passed, N failed`. |
| `make mutants` | The enabled rows of the mutant table `dv/mutants/table.tsv`. |
| `make synth` | Synthesis of the whole slice at 2,048 sets at the slow corner (`make synth-units` does each unit). See `syn/README.rst`. Outside CI. |
| `make model` | The protocol models with rumur. Outside CI. |

The file lists of the two builds are `rtl/sch_default.f` and `rtl/sch_minimal.f`. Lint waivers go inline in the RTL or in `rtl/waivers.vlt`, each with its reason. Generated files go to `build/`. The tool versions and which tool runs each step are in `tools/README.rst`.

A unit testbench lives in `dv/unit/<unit>/` as `tb_<unit>.sv`, `files.f` and `tests.txt`, and the runner finds it by itself. A failing test that may land is listed in `dv/known_issues.txt` with its reason. Mutants are drawn once with `python3 scripts/mutants.py draw`, and a unit's rows are enabled when its own tests pass.

## Results

| Target (from the requirements) | Result | Measured by |
|---|---|---|
| Random read misses from 32 agents, memory at 40 cycles, mirroring on: at least 0.45 lines per cycle | Mirroring is not built, so not measured as specified. Mirroring off: 0.494 with 2 requests open per agent, 0.497 with 8 open per agent | `make test` (`top/throughput_two_open`, `top/throughput`) |
| Unloaded read miss reaches AXI AR within 6 cycles | 6 cycles (mirroring off) | `make test` (`top/latency`) |
| First data beat leaves within 3 cycles of the last memory beat | 3 cycles | `make test` (`top/latency`) |
| Mirror-on upgrade from the sole sharer at most 2 cycles slower | not measured (mirroring not built) | |
| Poisoned read of a mirrored line corrected within 150 cycles | not measured (mirroring not built) | |
| 400 MHz at the slow corner on ASAP7 | met by the synthesis tool's layout estimate: +52 ps worst slack, 369,165 cells and 50 macros at 2,048 sets | `make synth` |

The slow-corner figure is a synthesis estimate with buffering assumed. No layout has been run.

## Known issues

- Mirroring is not built. `MIRROR_EN` has no effect and `BUILD` reads it as 0, so the default-build top tests, which expect it set, stop at that check and are listed in `dv/known_issues.txt`. Run with `+mirror_en=0`, every one of them that does not turn mirroring on passes.
- Under load dominated by a few hot lines, their requests fill the 32-entry park list, so each further one is refused, granted and resent, and up to 28 trackers sit reserved for RetryGrants in flight. An agent whose oldest request is such a refused one keeps its held misses behind it until a park entry is spare, while trackers stand free. Every request completes (`top/hot_full_load`), but the tracker occupancy it expects is not reached.
- The top-level tests `retry_mix` (both seeds) and `hot_full_load` (two of three seeds) miss one cover point each and are listed in `dv/known_issues.txt` with the figures seen. Every request completes and every other check passes.
- Failover is not built. The drain must answer every request held in the retry list with Retry and stop replays and RetryGrants until the handover, and the list's stage register is where that goes. A replay does not repeat the range check, which only failover can change.
- The message model's runs are cut to fit five minutes, and both models leave features out (listed in "Scilla-HN protocol models"). Tainted sets are not model-checked, and direct transfer only in two runs.
- Two mutant rows (m005, m007) survive and are waived with their reasons in `dv/known_issues.txt`. m005 is argued equivalent but not proved. Row m031 (a reset value in `sch_trk_entry`) survives every tracker test and stays out of CI. A SymbiYosys miter run showed it equivalent under the assumption that reset is asserted in the first cycle, but that run is not part of the project. Rows m003, m011, m013 and m021 left the table because their lines changed, and m031 to m034 were drawn to keep 30 rows. The rows of `sch_top` are not enabled.
- Verilator runs no `sch_sf` unit test, because its bench takes minutes to build there. The team simulator runs all of them.
- Line coverage is measured outside CI by `make top-cov` (Verilator, the minimal build at 64 sets): 95.2% of the line points over the top-level tests that run in that build. Branch coverage, the exclusion list and the test plan's cover points in the coverage report are not done. Formal proofs, `make pnr` (256 sets, all 64 trackers) and equivalence checking are not set up yet.
