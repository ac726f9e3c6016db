# Mutants

Every row of `table.tsv` is a deliberate test bug. It is a one-line fault in the RTL that `scripts/mutants.py` writes into a copy of `rtl/` and `dv/`, never into the product, and the row names the test that must fail on that copy. `make mutants` runs the enabled rows in CI, each against its unit test. A row whose test is `proof/<name>` is proved equivalent by induction instead (see the README). A row whose test is `top/<name>` builds the top-level testbench from the mutated copy and runs that one test, which takes a few minutes, so such rows are left out of CI and run by hand:

```
python3 scripts/mutants.py run --sim tools/hooks/sim_sv.sh --id m089
```

A failure that the testbench reports counts as a kill, and so does its cycle limit. A build error or a wall-clock time-out does not. The runner keeps only the logs of each copy, because every copy compiles its own model.

## Answer check of an owner's writeback (m077 to m110)

These rows plant faults in the logic that keeps an owner's writeback as its answer once the slice has taken its beat 0, or its header when it is header-only ("Scilla-HN interface", "Request checks"). The logic has four parts:

- Ingress announces a taken writeback to its entry in the cycle after the take (`ing_wb_valid`, `ing_wb_src`, `ing_wb_xid`).
- Ingress flags an InvAck or DgdAck of the same agent and XID in the take cycle and the cycle of the announcement (`ack_wb_open`), because the entry's own record is visible only after that. In the same announcement cycle it refuses a further beat 0 or header-only writeback of that agent and XID (`dat_wb_again`).
- Each tracker entry and each eviction entry keeps a bit per agent (`wb_owed`), set by the announcement and cleared with the agent's pending bit when the writeback's header arrives.
- With its bit set, an agent's ack is refused and so is the data-buffer lookup of a further beat 0 for the entry. A beat 1 is still looked up.

Each fault was run against every test of its unit bench on the team simulator, 34 tests of `sch_ingress` for `sch_ingress_dat.v` and 35 of `sch_trk` for the others (the `sch_trk` bench also holds `sch_snp` and `sch_sf_evict`). A fault counts as killed only by a test that passes on the unmutated RTL. The row names one of the failing tests. The four faults that no unit test kills were then built into the top-level testbench, `min64` and `def64`, and run against the top-level tests added for this check: the 25 directed runs `ended_wb_*`, `ended_evict_*` and `beat_state_other_xid` and `beat_state_ended_*` (11 in `min64`, 14 in `def64`), and, where these passed, the six seeded runs of `ended_wb_random`.

| Row | File | Fault | Unit tests that fail | Row's test |
|---|---|---|---|---|
| m077 | `sch_ingress_dat.v` | the refusal of a second writeback also refuses a beat 1 in the cycle after its beat 0 | 5 of 34 | `sch_ingress/wb_again` |
| m078 | `sch_ingress_dat.v` | the refusal of a second writeback ignores the announcement's valid bit | 10 of 34 | `sch_ingress/wb_again` |
| m079 | `sch_ingress_dat.v` | the refusal of a second writeback matches the agent's other XIDs instead of the same one | 1 of 34 | `sch_ingress/wb_again` |
| m080 | `sch_ingress_dat.v` | a second writeback is never refused | 1 of 34 | `sch_ingress/wb_again` |
| m081 | `sch_ingress_dat.v` | a beat 0 is announced before the data buffer has taken it | 3 of 34 | `sch_ingress/wb_flag_timing` |
| m082 | `sch_ingress_dat.v` | a header-only writeback is not announced | 3 of 34 | `sch_ingress/wb_flag_header` |
| m083 | `sch_ingress_dat.v` | the ack flag ignores the announcement's valid bit | 3 of 34 | `sch_ingress/wb_ended` |
| m084 | `sch_ingress_dat.v` | the ack flag needs both the take and the announcement | 2 of 34 | `sch_ingress/wb_flag_timing` |
| m085 | `sch_ingress_dat.v` | the ack flag misses the take cycle | 2 of 34 | `sch_ingress/wb_flag_timing` |
| m086 | `sch_ingress_dat.v` | no writeback is announced | 10 of 34 | `sch_ingress/wb_event_other` |
| m087 | `sch_ingress_dat.v` | the announcement names agent 0 | 10 of 34 | `sch_ingress/wb_event_other` |
| m088 | `sch_ingress_dat.v` | the announcement names XID 0 | 10 of 34 | `sch_ingress/wb_event_other` |
| m089 | `sch_trk.v` | an eviction's announcement also reaches the tracker of the same low XID bits | none | `top/ended_wb_random_s3` |
| m090 | `sch_trk.v` | an announcement reaches every tracker entry | 2 of 35 | `sch_trk/trk_ended_wb` |
| m091 | `sch_trk.v` | the tracker entries take agent 0 as the announced agent | 3 of 35 | `sch_trk/trk_ended_wb` |
| m092 | `sch_snp.v` | the tracker lookup sees every DAT-in beat as beat 1 | 2 of 35 | `sch_trk/trk_ended_wb` |
| m093 | `sch_snp.v` | the eviction lookup sees every DAT-in beat as beat 1 | 1 of 35 | `sch_trk/trk_ended_wb_evict` |
| m094 | `sch_trk_entry.v` | a tracker takes an ack from an agent that owes it a writeback | 3 of 35 | `sch_trk/trk_ended_wb` |
| m095 | `sch_trk_entry.v` | a tracker ignores the ack flag from ingress | 1 of 35 | `sch_trk/trk_second_answer` |
| m096 | `sch_trk_entry.v` | a tracker's writeback bit lasts one cycle | 3 of 35 | `sch_trk/trk_ended_wb` |
| m097 | `sch_trk_entry.v` | a tracker's writeback bit is kept only where the agent is no longer pending | 7 of 35 | `sch_trk/trk_ended_wb` |
| m098 | `sch_trk_entry.v` | a tracker lookup never refuses a further beat 0 | 3 of 35 | `sch_trk/trk_ended_wb` |
| m099 | `sch_trk_entry.v` | a tracker lookup refuses beat 1 instead of beat 0 | 3 of 35 | `sch_trk/trk_ended_wb` |
| m100 | `sch_trk_entry.v` | a tracker's writeback bits are never set | 3 of 35 | `sch_trk/trk_ended_wb` |
| m101 | `sch_sf_evict.v` | a tracker's announcement also reaches the eviction entry of the same low XID bits | none | `top/evict_pair_trk` |
| m102 | `sch_sf_evict.v` | every eviction announcement goes to eviction entry 0 | none | `top/evict_pair_ended` |
| m103 | `sch_sf_evict.v` | the eviction entries take agent 0 as the announced agent | 2 of 35 | `sch_trk/trk_ended_wb_evict` |
| m104 | `sch_sf_evict.v` | an eviction takes an ack from an agent that owes it a writeback | 2 of 35 | `sch_trk/trk_ended_wb_evict` |
| m105 | `sch_sf_evict.v` | an eviction ignores the ack flag from ingress | 1 of 35 | `sch_trk/trk_evict_second_answer` |
| m106 | `sch_sf_evict.v` | an eviction lookup never refuses a further beat 0 | 2 of 35 | `sch_trk/trk_ended_wb_evict` |
| m107 | `sch_sf_evict.v` | an eviction lookup refuses beat 1 instead of beat 0 | 2 of 35 | `sch_trk/trk_ended_wb_evict` |
| m108 | `sch_sf_evict.v` | an eviction announcement reaches every eviction entry | none | `top/evict_pair_owner_sharer` |
| m109 | `sch_sf_evict.v` | an eviction's writeback bit is kept only where the agent is no longer pending | 3 of 35 | `sch_trk/trk_ended_wb_evict` |
| m110 | `sch_sf_evict.v` | an eviction's writeback bit lasts only its announcement cycle | 2 of 35 | `sch_trk/trk_ended_wb_evict` |

The 30 rows that a unit test kills are enabled. With them, `make mutants JOBS=2` took 123 s against 97 s for the 66 rows before, both runs back to back on this 8-core machine while layout and testbench builds of other work kept it busy.

### Faults that only the top level sees

Four faults survive every unit test. Each lets an announcement reach the wrong entry. Three of them showed in none of the tests first written for the check, unit or top level, and are now killed by directed top-level tests of two entries open at once.

m089 lets an eviction's announcement (XID 64 to 71) set the writeback bit of the tracker whose XID has the same low bits. It passed the directed runs, which for this row were the versions before the verifiers' last change to `tests_ended_wb.cpp` and `tests_ended_wb_evict.cpp`, so `ended_wb_inv_def` and `ended_wb_dgdfwd_mirror` failed unmutated as well and do not count. It failed all six `ended_wb_random` runs, each in an eviction round on a `DAT_UNEXPECTED` that the test did not expect. In `ended_wb_random_s3` (round 2) the owner also owed tracker 0 a DgdWB. Tracker 0 took the announcement for XID 64 as its own, refused the DgdWB header when it came and logged `TRK_TIMEOUT` at the end of the round.

m101, m102 and m108 passed all 25 directed runs and the six `ended_wb_random` runs. Against six eviction-heavy top-level tests of `min64` that predate the check (`random_sf_evict`, `stress_min_io_evict`, `stress_min_poison_evict`, `second_answer_evict_sweep`, `sf_evict_open` and `retry_evict_full`, all of which pass unmutated), only `random_sf_evict` (seed 107) failed, on all three. Each fault needs two entries open at once, so the `evict_pair_*` tests were written for them. They run on legal traffic in `min64` and in `def64` with mirroring off. Every held line of a set gets the same holders, so the tests do not depend on the victim choice, and the runs give `+agent_ways=20` because one agent must hold all sixteen lines of a set.

| Test | Traffic | Must hold |
|---|---|---|
| `evict_pair_trk` | Agent 3 holds X Modified and shares every line of a full set with agent 4. Agent 14 reads X (Dgd, or DgdFwd with direct transfer, from tracker 0), and agent 25 reads a seventeenth line of the set (Inv from eviction XID 64 to agents 3 and 4). Agent 3 sends its whole DgdWB and, two cycles after beat 1, its InvAck to XID 64. | Nothing is logged, agent 14 gets X with agent 3's data, memory holds that data and a later read of the victim is served. |
| `evict_pair_ended` | Eviction XID 64 has a Shared victim whose sharers (agents 4 and 5) hold their InvAcks. Eviction XID 65 has a victim that agent 3 owns and receives the ended writeback of `ended_evict`: InvWB beat 0, a stray beat 1 under XID 66, the InvAck at +4 and agent 3's own beat 1 at +41. | The InvAck is logged as `RSP_UNEXPECTED` (NODE 3, ID 65, the victim), XID 65 keeps its line Busy and never writes it, and XID 64 completes once the InvAcks are let in. |
| `evict_pair_owner_sharer` | Agent 3 owns every line of one full set and shares every line of a second with agent 4. Agents 25 and 26 read a seventeenth line of each (XID 64 and XID 65). Agent 3 sends its whole InvWB to XID 64 and, two cycles after beat 1, its InvAck to XID 65. | Nothing is logged, memory holds agent 3's data for the first victim and later reads of both victims are served. |

All six runs pass on the RTL. Each fault was then planted in a copy of the tree and all three tests were run in both builds.

| Fault | `evict_pair_trk` | `evict_pair_ended` | `evict_pair_owner_sharer` |
|---|---|---|---|
| m101 | fails in both builds, `RSP_UNEXPECTED` (node 3, ID 64) of agent 3's InvAck | passes | passes |
| m102 | passes | fails in both builds, no `RSP_UNEXPECTED` for agent 3's InvAck to XID 65 | passes |
| m108 | passes | passes | fails in both builds on the checker's assertion that an eviction entry set a writeback bit without its own announcement |

With the checkers left out of the `min64` build, m108 fails `evict_pair_owner_sharer` at the ports as well, on an unexpected `RSP_UNEXPECTED` (node 3, ID 65) of agent 3's InvAck. The three rows now name these tests and, like m089, are not enabled.
The three rows were also run through `scripts/mutants.py run --id m101 m102 m108` (`min64`). Each named test passed unmutated first, and each row was killed with the failure given above.

Some one-line changes of this logic were not drawn, because we read them as equivalent. Loading `ing_wb_src` and `ing_wb_xid` on every cycle changes nothing, since every use is qualified by `ing_wb_valid`. Dropping the `& pending_next` clear of the writeback bits, or their clear at allocation, should change nothing either, because every use of a bit is qualified by the agent's pending bit, and an entry sets its pending bits only once, in the cycle after allocation, when the writeback bits are clear. That reading assumes that no entry closes with a pending bit set, which was not checked, and none of these changes was proved equivalent.

## Encodings of the shared include files (m111)

The row changes the code of the Handover record in the RTL's message include file from 23 to 24, an unused code of the SNP table. Every unit uses the same file, so the two slices of the top-level testbench still understand each other, and the fault shows only where a message leaves a slice. It showed nowhere while the top-level testbench took its encodings from the same file. The testbench now has its own header, written from "Scilla-HN interface", and its record monitor refuses a record code that the document does not give. Run as above on the testbench's `def64` build, `failover_mid_traffic` fails with `slice 0: unknown record opcode`.
