# Scilla-HN

Scilla-HN is a directory home-node slice for a 32-agent coherent mesh. Each slice is home for a hashed sixteenth of physical memory and can keep a mirror copy of its partner slice's range in its own memory. It is written in Verilog-2005, talks to memory through an AXI4 master and to software through APB, and targets 400 MHz on ASAP7.

```
 REQ in ──► sch_ingress ──► sch_pipe (S0..S4) ──► sch_trk ──► sch_egress ──► SNP / RSP / DAT out
 RSP in ──►  checks,           │   ▲     │          │   ▲         ▲
 DAT in ──►  retry list        ▼   │     ▼          ▼   │         │
 SNP in ─┐                  sch_sf   sch_snp ───── sch_dbuf ◄── sch_mem ◄──► AXI4 master
         │                  evict    sch_amo ──────┘               ▲
         └─────────────────► sch_min (mirror role) ───────────────┘
                             sch_mout (stream to partner) ──► sch_egress
                             sch_ras ◄──► APB, irq
```

## Features

The slice is specified with these features. The known-issues list below names the ones that are not built yet.

- 64 transaction trackers and a 32,768-entry inclusive snoop filter (16 ways by 2,048 sets) with full sharer vectors, SECDED per entry and an 8-entry eviction buffer
- Four credited fabric channels with 52-bit addresses, 64-byte lines and a 256-bit data path
- Far atomics (nine 64-bit operations) and direct owner-to-requester transfer
- Mirroring into a partner slice with early grant, mirror fills, poison recovery and failover
- Two shipped builds: default (`MIRROR_EN=1 AMO_EN=1 DCT_EN=1`) and minimal (all three 0)

## Build and test

The CI command, which `.ci/run` calls after installing what is missing:

```
make -k lint elab mutants test
```

On two cores the whole of `.ci/run` took 6 min 42 s, most of it in the top-level tests.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build. Until `sch_top` exists every module in the build's file list is linted on its own. Any warning fails. |
| `make elab` | The synthesis tool's elaboration check on each shipped build, which fails on a latch, a combinational loop, or an undriven or multiply driven net. |
| `make test` | Every unit test in `dv/unit/*/tests.txt` on the team simulator and on Verilator, then the top-level tests and the register header check. |
| `make mutants` | The mutant rows of `dv/mutants/table.tsv` that are enabled for CI. |
| `make synth` | Synthesis of the whole slice at the slow corner, once `sch_top` is in the build list (`make synth-units` synthesizes each unit on its own until then). See [syn/README.rst](syn/README.rst). |
| `make model` | The protocol models (outside CI). |

The file lists of the two builds are `rtl/sch_default.f` and `rtl/sch_minimal.f`, one file per line after `+incdir+rtl/include`. Lint waivers go inline in the RTL or in `rtl/waivers.vlt`, each with its reason. Generated files go to `build/`. The tool versions and which tool runs each step are in [tools/README.rst](tools/README.rst).

### Adding a unit

A unit testbench lives in `dv/unit/<unit>/` as `tb_<unit>.sv`, with `files.f` (paths from the repository root, RTL first, then checkers, then the testbench) and `tests.txt` (one line per test, the test name and then its plusargs). A test prints exactly one line `TEST PASSED <name>` or `TEST FAILED <name>: <reason>` and calls `$finish`. The runner finds new units by themselves. Their RTL is added by hand to the file lists of the builds that contain it.

The team simulator runs every unit test. Verilator runs the tests that `dv/verilator_tests.txt` selects, which is every unit test except those of `sch_sf`, whose bench took 327 s to build in Verilator and about a minute for each test (`make test` on 8 cores). Each test left out is printed as skipped.

A failing test that may land is listed in `dv/known_issues.txt` as `<unit>/<test>`, a tab and the reason (`<unit>/<test>@verilator` or `@sim` limits it to one simulator). The runner reports such a test as known and prints a reminder once it passes again.

### Mutants

`python3 scripts/mutants.py draw --count 30` draws lines with `shuf` over `rtl/hn/*.v` and `rtl/lib/*.v`, about half of them control lines, and gives each one fault from a fixed list of operators. A row's unit is the module that `sch_top` instantiates above its line, or `lib` for a library cell. A drawn row names no test (`-`). The table is committed before any run, and later draws only add rows.

Each row names one test as `<bench>/<test>`, for example `sch_mem/mem_random_1`, where the bench in `dv/unit/<bench>/` must compile the row's file. When the tests of a unit first pass, its rows get their tests and `python3 scripts/mutants.py enable <unit>` adds them to CI. The run first checks that each named test passes on the unmodified design, then applies each row to a copy of `rtl/` and `dv/` under `build/mutants/` and runs that one test in the team simulator. A row is killed when its test reports a failure or the simulator exits non-zero after the pass line. A build error, a wall-clock time-out or a run without a result line is reported and never counts as a kill. A surviving row fails the run unless it is listed in `dv/known_issues.txt` as `mutant/<id>` with its reason. `python3 scripts/mutants.py prune` drops rows whose line is gone, and a row that does not build is removed by hand with the reason in the commit message.

## Results

The figures below come from the top-level tests of `make test` (`top/latency` and `top/throughput`), which run the minimal build with `SF_SETS` at 64 and 256.

| Target (from the specification) | Result | Measured by |
|---|---|---|
| Random read misses from 32 agents, memory at 40 cycles, mirroring on: at least 0.45 lines per cycle | 0.31 lines per cycle in the minimal build (mirroring off), target missed; not measured with mirroring on | `make test` (`top/throughput`) |
| Unloaded read miss reaches AXI AR within 6 cycles | 6 cycles (minimal build) | `make test` (`top/latency`) |
| First data beat leaves within 3 cycles of the last memory beat | 3 cycles (minimal build) | `make test` (`top/latency`) |
| Mirror-on upgrade from the sole sharer at most 2 cycles slower | not measured yet (mirroring not built) | `make test` |
| Poisoned read of a mirrored line corrected within 150 cycles | not measured yet (mirroring not built) | `make test` |
| 400 MHz at the slow corner on ASAP7 | not measured yet | `make synth`, `make pnr` |

## Known issues

- The mirror units sch_mout and sch_min are not built, and sch_amo is tested on its own but left out of the build lists, so mirroring, atomics and direct transfer do not work in the slice. The top-level tests run the minimal build only.
- `top/throughput` gives 0.31 lines per cycle against the 0.45 target.
- `top/reset_traffic` fails: after a reset in mid-traffic an agent receives stale data, which is a data corruption.
- `top/wrio_victim_cross` fails: an IO read after a WrIO that met a crossing victim returns other data than the latest write, which is a data corruption.
- `top/ecc_double_excl` does not settle after an injected double-bit error, and `top/bad_requests` gets another answer than the expected error response for one bad request.
- slang warns that a function argument in sch_sf_update shadows a declaration, so `make lint` fails until it is renamed.
- The elaboration check warns of a read that can pass the end of a 72-entry array in sch_pipe_park, where simulation gives X and a netlist any value, and of a function in sch_pipe that reads signals other than its arguments, which simulation and a netlist can evaluate differently. These warnings are shown but do not fail the check.
- Two mutant rows (m005 and m007) survive their tests and are waived in `dv/known_issues.txt` with their reasons. m005 is argued equivalent but not proved.
- Verilator runs no `sch_sf` unit test, because its bench takes minutes to build there.
- `make pnr`, coverage and formal proofs are not set up yet, and `make synth` has not been run on `sch_top`.
