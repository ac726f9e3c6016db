# Scilla-HN

Scilla-HN is a directory home-node slice for a 32-agent coherent mesh. Each slice is home for a hashed sixteenth of physical memory. It keeps an inclusive snoop filter of every line its agents hold, serializes requests per line, snoops holders, reads and writes memory through an AXI4 master and grants lines to the agents. It executes far atomics, lets an owner send a line straight to the requester, and mirrors its range into a partner slice, which keeps a second copy in its own memory. Software reaches it through APB. The RTL is Verilog-2005, with SystemVerilog only in the bound checkers and testbenches, and targets one 400 MHz clock on ASAP7.

```
 REQ in ──► sch_ingress ──► sch_pipe (S0..S4) ──► sch_trk ──► sch_egress ──► SNP / RSP / DAT out
 RSP in ──►  checks,           │   ▲     │          │   ▲         ▲
 DAT in ──►  retry list        ▼   │     ▼          ▼   │         │
 SNP in ─┐                  sch_sf   sch_snp ───── sch_dbuf ◄── sch_mem ◄──► AXI4 master
         │                  sch_sf_evict  sch_amo ───┘            ▲
         │                  sch_mout: records to the partner ──► sch_egress
         └──────────► sch_min: mirror role ───────────────────────┘
                             sch_ras ◄──► APB, irq
```
The specification is in `doc/`: "Scilla-HN interface" (`doc/interface.rst`, everything seen at the ports and registers), "Scilla-HN architecture" (`doc/architecture.rst`), "Scilla-HN protocol models" (`doc/models.rst`), the design review (`doc/design_review.rst`) and the test plan (`doc/testplan.rst`). The C register header `sw/sch_regs.h` is generated from `rtl/include/sch_regs.vh` by `scripts/gen_regs_header.py`, and `make test` checks that it is current.

## Features

Every feature below is built and exercised by top-level tests in the build that ships it. The figures under "Results" were measured on this RTL unless a row says otherwise. This RTL holds every feature of the requirements' three releases, but it is not release 1.0, because a release may have no known hang, and a mirroring drain still hangs in the cases that `top/mirror_off_window_full`, `top/mirror_off_window_full_32` and `top/mirror_off_set_kept` build (known issues). In each of them the copies that agents send for the drain's snoops fill the mirror's data pool, and the receiver's sweep behind Stop either never starts or keeps them. The other known issues are missed figures and limits that software must respect. The one other hang listed follows two faults in one shadow row's owned bits together with an uncorrectable entry of the same row, which is past what the owned bits' SECDED corrects, and the requests that `top/mirror_soak_memory_starved`, `top/failover_random_mirror_stall` and `top/stress_def_retry_grant_wait` leave open past their bound of 20,000 cycles all complete when the bound is lifted. Each of the three also runs with the bound at 60,000 cycles (the same name with `_long`), so that its end-of-run checks run on that load.

Built and tested in the minimal build (`MIRROR_EN=0 AMO_EN=0 DCT_EN=0`):

- Four credited fabric channels (REQ, SNP, RSP, DAT) with 52-bit addresses, 64-byte lines and a 256-bit data path, credits returned after reset and after the snoop filter clear walk
- Request checks that log a malformed request and answer it with an error response, the per-agent limit of 8 open requests, and a retry list that holds every request that finds no tracker, whole, and replays it on a tracker reservation, oldest first per agent and round robin over the agents, with Retry and RetryGrant left for refusals in the pipeline
- Five-stage request pipeline with same-line parking in arrival order, same-set forwarding, posted snoop filter writes and no replay
- 64 trackers that take each snoop answer, CompAck and IO write data only from the agent that owes it, with owner-writeback capture, a parked-victim slot and a programmable progress timeout
- Snoop filter of 16 ways by `SF_SETS` sets (2,048 by default, 32,768 entries) with full sharer vectors, SECDED per entry, class-then-pseudo-LRU victim choice, taint after an uncorrectable error, and an 8-entry eviction buffer that back-invalidates a victim's holders
- RdShared, RdOwn, Upgrade, CleanEvict, VictimWB (clean and dirty, crossing a snoop), RdIO, WrIO (full and partial), CompAck closing every cacheable grant
- 64-line data buffer with byte-mask merge and poison per beat, which data from an agent that replaces every byte of the beat clears, AXI4 master with 32 reads and 16 writes open, same-line write order, poison on RUSER and error responses. Each class (home, mirror) issues its oldest request whose line has no open write, and a write is open from its acceptance until its B in either class. Once DAT data has been refused the buffer's write port 64 cycles in a row, no new read is issued until it is written, which bounds its wait to 128 cycles
- APB registers, error log, counters, interrupts and ECC injection

Built and tested in the default build besides (`MIRROR_EN=1 AMO_EN=1 DCT_EN=1`):

- Mirroring into the partner slice. `sch_mout` sends a numbered record for every Inv, OwnerSnoop, Grant, Fill, Fetch and HomeWrite of a mirrored line, with a window of 32 unretired records and a 16-record queue, keeps the line Busy until its MirrorAck, grants early when the mirror is the only copy to invalidate, and runs turn-on, the drain with its Stop record, the abort and the MirrorAck timeout. `sch_min` keeps the stream queue, per-source queues of writeback copies in a 64-entry descriptor pool and a 64-line data pool, and a shadow directory with the SF's geometry under SECDED, with each row's owned bits under SECDED of their own. Its ordering engine is a four-stage pipeline that starts one job a cycle (a record in sequence order or a victim check), forwards a row to the same-set job behind it, and sends the records behind a waiting record back while victim checks go on. Once Stop is in and its data pool is short, it drops the held copies that no record ahead of Stop names. It orders writebacks under the three rules of "Scilla-HN interface", serves mirror fills to nearby requesters, answers Fetches for poison recovery, and writes the mirror region through `sch_mem` at mirror priority under the starvation bound
- Poison recovery: a poisoned home read of a mirrored line is served from the mirror copy and the home copy is rewritten
- Fills at an abort: a Fill whose record had not left is served from home memory at once, and one whose record had left waits for the requester's CompAck, a FillFail or the fill wait of `MIRROR_TIMEOUT` cycles, so the requester gets exactly one answer
- Far atomics in the slice: the ten 64-bit operations in `sch_amo`, fed by the trackers through `sch_trk_amo` after every copy of the line is recalled, written back with the word's strobes, answered with AMO_RESP, and sent to the mirror as a HomeWrite on a mirrored line
- Direct transfer: RdShared and RdOwn that find another owner send it DgdFwd or InvFwd, and the owner sends the line to the requester

- Failover, started by `CTRL.FAILOVER_START` or by the memory error threshold. The home answers its range with Retry, drains its trackers, recalls every line through the eviction buffer with a walk of the SF and sends Handover. The mirror promotes once every earlier record and its memory writes are done, serves the old range from its mirror region and turns its own mirroring off, and the old home answers its former range with WRONG_HOME naming the new home. Refused starts, the abort of a failover whose partner stops answering, and reset after an abort are built as "Scilla-HN interface" gives them. Handover is answered with MirrorAck or HandoverRefused, so that a failover started at both slices completes for the lower slice id and the other slice's drain ends as a refused start.

## Build and test

The CI command, which `.ci/run` calls after installing what is missing:

```
make -k lint elab mutants test coverage formal
```

| Target | What it does |
|---|---|
| `make lint` | Every RTL file as the formatter leaves it, then Verilator `-Wall` and slang on `sch_top` in each shipped build. Any warning fails. |
| `make elab` | The synthesis tool's elaboration check on each shipped build, which fails on a latch, a combinational loop, or an undriven or multiply driven net. |
| `make test` | Every unit test in `dv/unit/*/tests.txt` on the team simulator and the subset in `dv/verilator_tests.txt` on Verilator, every top-level test of `dv/top/tests.txt` once, and the register header check. Builds and tests share one pool of `JOBS` workers, `nproc` by default. Prints `N passed, N failed`. |
| `make mutants` | The enabled rows of the mutant table `dv/mutants/table.tsv`. A row that names `proof/<name>` is proved equal by induction instead of being run against a test, and the rows that name `top/<name>` are not enabled, because each needs a top-level testbench build (see `dv/mutants/README.md`). The proof file `dv/mutants/proofs/<name>` names the module the proof is made at (the mutated module or its parent) and the registers that may differ, each with its condition. It may also name inputs that are idle during reset and the cycle after it, which are then proved of the parent, once with the module and once with its mutant inside. |
| `make coverage` | Line and branch coverage of the RTL in the default and minimal builds (`def64`, `min64`) over their top-level tests, counted by Verilator and checked by lcov. It takes the data that `make test` left, and runs the tests of a build itself only when its data are missing or older than the RTL, the testbench, the test list or the exclusions. Fails under 90% of lines or branches, on a failed test whose failure is not the one listed for it in `dv/known_issues.txt` (a listed failure's data are counted), on a test that ran without a verdict or data, or on a required cover point of the test plan that was never hit. Exclusions and their reasons are in `dv/coverage_waivers.txt`. |
| `make formal` | The SymbiYosys proofs under `dv/formal`, three at a time, one line each with result, engine, depth and time. A fail, a time-out (240 s a proof) or an undecided proof fails the target. The proofs and what they leave out are listed in the test plan ("Formal proofs"). |
| `make synth` | Synthesis of `sch_top` at 2,048 sets in both shipped builds at the slow corner, with each build's cells, macros, worst slack and worst path (`make synth-units` does each unit). See `syn/README.rst`. Outside CI. |
| `make pnr` | Layout of the whole slice (`sch_top`, default build, 256 snoop-filter sets, all 64 trackers) as one block at the slow and fast corners, from one configuration and one constraints file at 400 MHz, on 4 cores (`PNR_CORES`). Fails on negative setup or hold slack, a router DRC violation, an unrouted net or a report it cannot read. See `syn/README.rst`. Outside CI. |
| `make pnr-paths` | Times the answer checks' paths (from the ingress DAT queue head, the writeback event register and the RSP register) on the finished layout of `make pnr`, with `syn/pnr/answer_paths.tcl`. See `syn/README.rst`. Outside CI. |
| `make pnr-units` | The same flow on each unit of `sch_top` alone, every unit port with a 30% budget of the period. `PNR_UNITS="sch_ras sch_egress"` runs a subset. Outside CI. |
| `make equiv` | Proves the netlist of each unit that layout takes equal to its RTL, default build at 256 sets. Synthesized netlists by default, `EQ_NETLISTS=routed` for the routed ones. See `syn/README.rst`. Outside CI. |
| `make gate-sim` | Synthesizes `sch_top` (default build, 64 sets) and checks the netlist: every control output known after a reset from X, and the top-level tests of `GATE_TEST` (three by default) on two netlist slices. See `syn/README.rst`. Outside CI. |
| `make model` | The protocol models with rumur. Outside CI. |

The file lists of the two builds are `rtl/sch_default.f` and `rtl/sch_minimal.f`. Lint waivers go inline in the RTL or in `rtl/waivers.vlt`, each with its reason. Generated files go to `build/`. The tool versions and which tool runs each step are in `tools/README.rst`.

`make test` runs each top-level test once, on one simulator:

| Tests | Simulator |
|---|---|
| Unit tests (`dv/unit`) | The team simulator, and Verilator too for the subset in `dv/verilator_tests.txt` |
| Top-level tests of `def64` and `min64` | Verilator, in the coverage build, so that one run gives both the verdict and the coverage data |
| Top-level tests of `def256` and `min256` | The team simulator |

A top-level test has 300 s of wall clock on the team simulator and 900 s in the coverage build, and the testbench stops it at its cycle limit (`+cycles` in `dv/top/tests.txt`). The runner starts the testbench builds first and then the tests with the highest cycle limits, so that no long test is left to start last. Unit test logs are in `build/test`, those of the team simulator's top-level runs in `build/top/logs` and those of the coverage build in `build/coverage/<build>/logs`.

### CI time

`.ci/run` took 21 minutes from a clean clone of commit 8c137b6 with an empty HOME on an 8-core machine, lcov installed by the script first, while fault-probe builds and runs of the top-level testbench kept two to six cores busy for its first six minutes. Its own timestamps give lint and elab about 25 s, `make mutants` 86 s (91 killed and 3 proved equivalent of 96 enabled rows, the two waived rows surviving), `make test` 17.4 minutes (744 passed, 0 failed, the 12 `sch_sf` unit tests that Verilator does not run listed as skipped, and the ten listed runs of the eight tests listed as known issues each failing with its listed text, two of them on both simulators), `make coverage` 8 s on the data that `make test` left (lines and branches 99.0% and 98.6% in `def64`, 95.6% and 94.3% in `min64`, 60 of 60 cover points over 265 runs), and `make formal` 66 s (11 of 11 proofs). An earlier run of commit 40c5641 on a quiet machine took 11 minutes. An earlier run on a machine that other layout and simulation jobs kept busy failed `top/throughput_store` and `top/throughput_store_mirror` on the team simulator's wall clock of 300 s. Run alone on a quiet machine, each took 75 s.

A unit testbench lives in `dv/unit/<unit>/` as `tb_<unit>.sv`, `files.f` and `tests.txt`, and the runner finds it by itself. A failing test that may land is listed in `dv/known_issues.txt` with the text that its failure line gives (for example `open past the bound of 20000 cycles`) and its reason. The runner takes a listed test as a known failure only when its failure line contains that text, and any other failure of it fails the run. A listed test that passes is reported as now passing and does not fail the run. Mutants are drawn once with `python3 scripts/mutants.py draw`, and a unit's rows are enabled when its own tests pass.

## Results

Figures from the top-level tests at the harness fabric's nominal latency of 20 cycles and memory at 40 cycles, from one run of `.ci/run` on commit 40c5641 (`make test`: 744 passed, 0 failed, 12 skipped, and the ten listed runs failing with their listed text). The settled throughput figures were measured on commit 84baee3, whose RTL lacks the memory master's home turns, the sweep behind Stop, the pipe's change to the claim for record room and the changes of ec6d908 and later (answer checks and their later changes for owner writebacks, reservation timer, poison per beat and the APB wait in reset), by running those tests alone with a longer warm-up on the command line. With the test list's warm-up, 84baee3 gave the same figures as ec6d908 in every row of `make test`, and 40c5641 was not compared with it. The coverage row is from `make coverage` in the same run of `.ci/run`.

| Target (from the requirements) | Result | Measured by |
|---|---|---|
| Random read misses from 32 agents, memory at 40 cycles, mirroring on: at least 0.45 lines per cycle | 0.497 with 8 requests open per agent, 0.494 with 2 open (mirroring off: 0.495 and 0.493) after the test list's 2,000 cycles of warm-up. With the agents' caches full (`+warmup=20000` on the command line, each test run alone) 0.487 and 0.480 (0.489 and 0.482) | `make test` (`top/throughput_mirror`, `top/throughput_mirror_two_open`, `top/throughput`, `top/throughput_two_open`) |
| Random store misses from 32 agents (RdOwn with their victims and CleanEvicts), memory at 40 cycles: no figure in the requirements, measured only | 0.204 store-miss lines per cycle with mirroring on and 0.235 with it off (0.239 and 0.281 counting the loads) after the test list's 3,000 cycles of warm-up, which read high because the agents' caches are not yet full. Settled, over 40,000 cycles after 30,000 of warm-up (`+warmup=30000 +window=40000` on the command line, each test run alone): 0.177 with mirroring on and 0.165 with it off (0.208 and 0.192 counting the loads). See the test plan, "Throughput warm-up" | `make test` (`top/throughput_store_mirror`, `top/throughput_store`) |
| Unloaded read miss reaches AXI AR within 6 cycles | 6 cycles with mirroring on, fills on and nearby requesters, and 6 with mirroring off | `make test` (`top/mirror_latency`, `top/latency`) |
| First data beat leaves within 3 cycles of the last memory beat | 3 cycles | `make test` (`top/mirror_latency`, `top/latency`) |
| Mirror-on upgrade from the sole sharer at most 2 cycles slower | 9 cycles with mirroring on and 9 with it off, after the first MirrorAck that follows turn-on | `make test` (`top/mirror_upgrade_delta`) |
| Poisoned read of a mirrored line corrected within 150 cycles, home copy rewritten | 116 cycles from the poisoned beat to beat 1 of the corrected grant, home copy rewritten | `make test` (`top/mirror_poison_time`) |
| Each routed netlist proved equal to its RTL | Not met. The routed netlists of all 13 unit layouts of `make pnr-units` are proved equal to their RTL (default build, 256 sets), and so are the synthesized netlists of all 13 units. `sch_ingress`, `sch_trk`, `sch_snp` and `sch_sf_evict`, which the answer check of an owner's writeback changed, were checked again on commit b850aaa, both netlists of each. `sch_egress`, `sch_ras` and `sch_dbuf` were checked on commits 4fc6ea1, 5adc52c and ec6d908, and the other six on earlier commits, whose RTL for them is the same. The routed netlist of the whole slice from `make pnr` (692,102 cells) gave no answer in one run with a budget of 2,400 s, so no netlist of the whole slice is proved (known issues). Figures in `syn/README.rst`, "Equivalence" | `make equiv`, `make equiv EQ_NETLISTS=routed` |
| The synthesized netlist passes one top-level test and leaves reset from X with every control output known | `top/mirror_fill`, `top/second_answer_evict_mirror` and `top/beat_state_after_drop_def` pass on two netlist slices (default build, 64 sets, 600,929 cells and 88 macros a slice, commit b850aaa). From X, all control outputs are known from the second cycle of reset through the 421 cycles checked, with a STATUS read. On the netlist of commit ec6d908, whose RTL lacks the later answer checks of owner writebacks and the beat state changes, `top/apb_reset_release_def`, `top/wrio_full_poison_def`, `top/answer_owner_wb_wrong_src_def`, `top/rsv_timer_grant_wait_random_def`, `top/mirror_worked_timeline`, `top/dbuf_poison_recovery_burst` and `top/mirror_first_cycle` passed as well. Figures in `syn/README.rst`, "Gate-level simulation" | `make gate-sim` |
| 400 MHz at the slow corner on ASAP7 | met by the synthesis tool's layout estimate, both builds at 2,048 sets: default +11.4 ps (606,842 cells, 273 macros), minimal +112.4 ps (435,427 cells, 54 macros). The default build's worst path runs from the mirror receiver's engine to the shadow directory RAM's write data, and the minimal build's from the request pipeline's park list to the retry list in ingress. Run on commit b850aaa | `make synth` |
| 400 MHz at the slow corner on ASAP7, laid out as one block | Met on commit b850aaa: 602,814 cells and 101 macros, every net routed with no router DRC violation and no wiring fault, setup met at WC (+28.9 ps) and BC (+1,005.1 ps), hold met at WC (+19.9 ps) and BC (+6.7 ps), every port with a minimum and maximum delay (38.1 minutes, 9.9 GB). The answer checks' paths from the ingress DAT queue head, the writeback event register and the RSP register, timed on this layout at WC, meet with +91.0 ps at the least. Runs one to five missed and every later run passes. Figures in `syn/README.rst`, "Layout" | `make pnr`, `make pnr-paths` |
| 400 MHz at the slow corner on ASAP7, laid out unit by unit | 12 of 13 units met. All 13 at 256 sets have every net routed with no router DRC violation, with a 30% budget at every unit port. `sch_ingress`, `sch_trk`, `sch_snp` and `sch_sf_evict` were laid out again on commit b850aaa. `sch_trk` (190,008 cells) misses setup at WC by 37.6 ps on its port-to-port fast grant path, from `mem_trk_rd_tag` to `trk_egr_dat_hdr` (known issues), against 15.2 ps on commit bfcd349. The other twelve meet setup and hold at WC and BC: `sch_ingress` (+173.6 ps setup at WC), `sch_sf_evict` (+274.8 ps) and `sch_snp` (+532.8 ps) from these runs, `sch_egress` on commit 4fc6ea1, `sch_ras` on 5adc52c, `sch_dbuf` on ec6d908, and `sch_min`, `sch_pipe`, `sch_mem`, `sch_sf`, `sch_amo` and `sch_mout` from earlier runs, each on RTL that is unchanged since. The least setup slack of those is +79.3 ps at WC (data buffer) and the least hold slack +4.2 ps (request pipeline and mirror receiver, BC). Figures in `syn/README.rst`, "Unit by unit" | `make pnr-units` |
| 90% of the RTL's lines and branches in each shipped build | default build 99.0% of lines (3,692 of 3,728) and 98.6% of branches (2,373 of 2,407), minimal build 95.6% (2,541 of 2,659) and 94.3% (1,673 of 1,775), 60 of 60 required cover points hit over 265 runs (exclusions in `dv/coverage_waivers.txt`) | `make coverage` |

The `make synth` figures are synthesis estimates with buffering assumed. Laid out as one block by `make pnr`, the slice first missed setup at WC by 69.7 ps on paths that cross the die between units and ports. Those paths were mended in the RTL, the router was brought to finish at the pins of the register-file macros, a hold margin in the repair closed two input ports that missed hold by 0.7 ps, and the data buffer's beat-poison paths were moved one stage later. Every run from the sixth on passes at both corners. On the current RTL the worst path at WC runs from the ingress DAT queue head into the data buffer's byte mask with +28.9 ps (table and paths in `syn/README.rst`, "Layout").

## Known issues

- A mirroring drain hangs when its window fills with late HomeWrites before Stop leaves, because the sweep behind Stop only starts once Stop has reached the mirror. `top/mirror_off_window_full_32` (seed 1108) turns mirroring of slice 1 off while 32 AMOs of its range read memory for 3,000 cycles. Readers then snoop 80 lines that agents hold Modified with the mirrored mark, and from cycle 1,210 the 80 DgdWB copies keep slice 0's DAT input full with no record unretired. The HomeWrite records leave from cycle 3,970 to 4,153 and fill the window, and every HomeData waits in the fabric behind the copies, so the first record never retires and Stop never leaves. At cycle 20,919 an AMO's tracker logs `TRK_TIMEOUT` after `PROGRESS_TIMEOUT` (20,000 in the testbench) and the run stops, with slice 0's DAT input then 19,710 cycles without a credit. Seeds 2108 and 3108 and the 40-AMO row `top/mirror_off_window_full` (seeds 1107, 2107 and 3107, slice 0 the home, HomeData held in the fabric until the copies fill the pool) end the same way. Holding every transaction of a drain that snoops an owner until Stop has left the home would close this gap, and it is not built. `sch_min/drain_orphans_queue_full` builds the same case at the receiver alone. The case is written up in `dv/tests/cases/mirror_off_window_full.txt`.
- The mirror receiver's sweep behind Stop ("Scilla-HN architecture", "Mirror receiver" and "Ordering engine") drops the copies that a mirroring drain's snoops send, but it keeps every copy of a line in the set of an Inv or Grant still ahead of Stop, and a drain hangs when such copies fill the data pool. `top/mirror_off_set_kept` (seeds 1109, 2109 and 3109) turns mirroring of slice 0 off behind a slow AMO and five slow RdOwns in five SF sets, while readers snoop 70 lines that agents hold Modified with the mirrored mark in those sets. Stop leaves behind the AMO's HomeWrite and the five Grant records, but the sweep keeps all 70 copies, the HomeData never gets in, and an AMO's tracker logs `TRK_TIMEOUT` at about cycle 20,900 with the 7 records unretired. The same test with the Grants in other sets (`top/mirror_off_set_apart`) passes, the drain ending about 100 cycles after Stop leaves. No bound has been proved either on the pool lines that the records behind the first one can hold, which was found by reasoning, and no test shows it. `sch_min/drain_orphans` and `top/failover_refused` check the case that the sweep covers. `sch_min/drain_orphans_same_set` builds the same case at the receiver alone. The case is written up in `dv/tests/cases/mirror_off_set_kept.txt`.
- `sch_trk` laid out alone (`make pnr-units`) misses setup at WC by 37.6 ps on its fast grant path, from the port `mem_trk_rd_tag` to the port `trk_egr_dat_hdr` (commit b850aaa, 15.2 ps on commit bfcd349 and 32.4 ps on commit 4fc6ea1). Alone, the unit gives that path only the 40% of the period that the two 30% port budgets leave, and its answer checks added 27,500 cells and a larger die, none of them on that path. The whole slice, where the path runs from the memory master to egress, met setup with +28.9 ps at WC on commit b850aaa (`make pnr`), and the unit's routed netlist is proved equal to its RTL. Figures in `syn/README.rst`, "Unit by unit".
- `top/mirror_soak_memory_starved` fails its request bound of 20,000 cycles, after two attempts to meet it. With every mirror-region write held 64 cycles at AW, each slice completes about one request per 50 cycles while up to 256 can be open at it, so the median request takes about 11,500 cycles. Run on commit 84baee3 with the bound lifted (`+request_bound`, seed 514, 88,697 cycles) and a per-request latency print in a local copy of the agent model, which the repository does not hold, 5 of 3,514 requests took longer than 20,000 cycles, the worst 26,543, the 99th percentile 17,869 and the median 11,533. These are the figures of the RTL before the data buffer's AR hold as well. The print gives each request's times at the slice's ports. About a third of the five late requests' time passed before a Retry, which three of them got 11,700 to 13,100 cycles after they reached the slice with no message in between, so they had been held in the retry list and then refused in the pipeline. The other two got no Retry, and the first memory read of their line came 8,900 and 16,500 cycles after they arrived. While it was open, each late request saw two other requests for its line answered before its own, and its own answer left 4,200 to 5,000 cycles after the one before it. A refused resend waits in its park entry under a resource claim, so no request is answered Retry twice outside a failover drain (`top/mirror_retry_once`).
- `top/failover_random_mirror_stall` fails its request bound of 20,000 cycles from load, not from a hang. Home memory traffic now waits for at most one starved mirror write at a time, because the two classes take turns at the memory ("Scilla-HN interface", "Memory interface"), and slice 1 now hands over 3,977 to 6,612 cycles after its failover starts (seed 759664 took 19,214 cycles before). Seeds 759663 to 759666 still leave one request each open past the bound, at about cycle 20,120, and all four pass with the bound lifted, the longest run ending at 28,854 cycles (seed 759665). Seeds 789663 and 790663 fail in the same way, at cycles 20,113 and 20,128, and pass with the bound lifted (26,682 and 29,759 cycles). Traced with seed 789663, the late RdOwn was answered Retry by the new home 3,300 cycles after its redirect and had no RetryGrant by cycle 20,113, while that slice sent 170 RetryGrants to others. The other seeds were not traced.
- A shadow row's owned bits are under SECDED, so a single fault there is corrected and two are detected ("Scilla-HN interface", "Shadow directory errors"). When two faults in the owned bits meet an uncorrectable owned entry of the same row, the lost way is counted as not owned, and Handover never retires, so the failover hangs with the old home answering Retry until the pair is reset. Three or more faults in the owned bits can let Handover retire early. The owned bits are corrected only when their row is read, so single faults can build up in a row that is not read. `sch_min/owned_two_faults` and `sch_min/owned_double_lost_owner` run the two-fault cases.
- An abort relies on software for two things that the slice cannot see ("Scilla-HN interface", "Fills at an abort" and "Turning mirroring off and abort"). A partner that sends FillData so late that the requester's CompAck reaches the home after the fill wait gives the requester a second answer, so a stopped partner must be reset well within `MIRROR_TIMEOUT` cycles of the abort. A partner that is still running after an abort that dropped its Stop must be reset before mirroring is turned on again.
- Under load dominated by a few hot lines, their requests fill the 32-entry park list, each further one is refused, granted and resent, and up to 28 trackers sit reserved for RetryGrants in flight. An agent whose oldest request is such a refused one keeps its held misses behind it until a park entry is spare.
- `top/stress_def_retry_grant_wait` fails its request bound of 20,000 cycles by load. It was found by a random sweep of the default build with mirroring off: 32 agents keep 8 requests open on 16 lines, 40 % of them RdIO, WrIO and AMOs, and memory reads take 80 to 480 cycles (seed 8309). A WrIO of agent 27 is answered Retry at cycle 6,415, 6,252 cycles after it was sent, and gets its RetryGrant only at cycle 20,002. Over the run the 1,024 RetryGrants come a median of 2,969 cycles after their Retry. "Scilla-HN interface" ("Retry") sends a RetryGrant only while a park entry is spare and gives no bound on that wait, so no rule is broken. No request is answered Retry twice, and the run passes with the bound at 60,000. It also passes with reads at a fixed 80 cycles or without the IO share.
- An agent that ends its own writeback with a stray beat 1 of another message (a rule break) leaves the snoop's tracker or eviction entry waiting for good, as "Scilla-HN interface" ("Request checks") gives it. A tracker that waits so also holds up turning mirroring off, whose drain then never ends, so software must end it with `CTRL.MIRROR_ABORT`, which `top/ended_wb_dgdfwd_mirror` and `top/ended_wb_inv_def` do before they reset the home. The interface states the wait but not its effect on the drain.
- Direct transfer: an RdOwn whose owner answers InvFwd with "victim already sent" and whose home read is then poisoned is granted with its poison, not repaired from the mirror, as "Scilla-HN interface" ("Poison recovery") gives it. `top/dct_fallback_poison` checks it.
- Two mutant rows survive and are waived in `dv/known_issues.txt`, the most allowed. m007 is not equivalent at the data buffer port (explained there). m037 only changes the reset value of the pool's queued-line flag, but its equivalence proof has to be made at `sch_min` and does not finish within the runner's limit. m072, which rebuilds a shadow row's owned bit from the entry's owned field without its valid bit, is killed by `sch_min/handover_invalid_owned`. That test plants a good code word with the valid bit clear and the owned field and an owner set, and with the mutant Handover never retires. The two tests written for it earlier (`handover_lost_owned_field` and `handover_lost_valid_bit`) pass with and without it. m005, m031 and m047 are proved equivalent by induction proofs in `dv/mutants/proofs`. Rows m040, m041, m042, m045, m046 and m067 left the table because their lines are gone. The receiver's event flag was redundant, the shadow's hit-way encoder became a hit vector, the ordering engine was rewritten, and the memory master's read-side stale check changed with its new issue order. The rows of the answer check of an owner's writeback, m077 to m110, are described in `dv/mutants/README.md`. Four of them fail no unit test and name the top-level test that kills them. Three of these (m101, m102 and m108) let an eviction entry take another entry's writeback announcement and are killed by the directed tests `top/evict_pair_trk`, `top/evict_pair_ended` and `top/evict_pair_owner_sharer`, which keep two entries open at once.
- The message model's runs are cut to fit five minutes, and the models leave features out (listed in "Scilla-HN protocol models"). The Stop and failover run is split into `msg_stop`, `msg_failover_abort` and `msg_failover_handover` with two agents, which took 61 s, 68 s and 19 s of their 300 s at a load of about 20 on 8 cores (`make -C model`). No run in `make model` takes Stop and failover together. `msg_chain` ran out of time on a heavily loaded machine and passed in 178 s alone. The pair model of failover at both slices passes (`pair_both`, `pair_abort`). Tainted sets, turn-on and the resource claim of waiting park entries are not model-checked.
- Verilator runs no `sch_sf` unit test, because its bench takes minutes to build there. The team simulator runs all of them.
- The equivalence checker gave no answer on the whole `sch_top` netlist, synthesized (one run, 2,400 s budget) or routed by `make pnr` on commit ec6d908 (one run, 2,400 s budget), so the top's own logic (the reset synchronizer, the build options' tie-offs and the wiring between units) is proved only through the units and checked by `make gate-sim` in simulation.
- Coverage counts the top-level tests only, not the unit tests.
- The top-level testbench takes its encodings from its own header, written from "Scilla-HN interface", so a wrong value in the RTL's include files shows at the ports (mutant m111). A probe planted one-line value faults of those files in copies of commit 8f3a8cc, whose RTL and testbench are those of this commit, and ran the `def64` and then `min64` tests on each, at most 40 a build, until one failed. Of 295 faults written, 98 were run before the time set for it ran out. 93 were killed, 3 broke the build and 2 were stopped undecided: `RSP_ERR_W` 3 to 4 passed the first 16 `def64` tests and some later ones, and `PARK_ENTRIES` 32 to 31 passed 40 `def64` tests and 14 `min64` tests. The other 197 were not run. Some kills came from the bound checkers, which take their values from the same include files, and not from a port check. By reading, and not by a run, no top-level test reads the FIRST_* registers or ERR_COUNT_CLEAR, the interrupt bits ERR_LOGGED, LOG_OVERFLOW and TRK_TIMEOUT, the COUNT field of ERRLOG_STATUS or the error code MEM_WRITE_ERROR, no test reads back PROGRESS_TIMEOUT, STARVE_BOUND or MIRROR_TIMEOUT or checks PSLVERR on a write, and the agent model answers an unknown snoop opcode as a Dgd. A wrong value of these would show at the ports with no top-level test looking. The interface checker and the testbench top take port widths and their own checks from the RTL's message include file.
