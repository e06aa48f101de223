# Pipersville-DMC

A memory controller with four AXI4 ports for one 72-bit channel of sectored
DRAM. Every request carries an 8-bit word mask, and the controller opens only
the sectors of a row that the mask selects and moves only the words it names.

```
 AXI x4 --> pv_port x4 --+--> pv_msk --> pv_que (read 64) --+
                         |                                  +--> pv_sch --> pv_phy --> DFI
                         +--------------> pv_que (write 48) +      ^
                         |                pv_wdp (48 lines)        |
                         |                             pv_bnk pv_act pv_bst pv_pwr
                         +<-- R -- pv_rdp (ECC, 128 lines) <-- read data -- pv_phy
 APB --> pv_reg
```

## Features

- Four AXI4 slave ports with 256-bit data, INCR and WRAP bursts of every
  length and size, narrow and unaligned transfers, per-ID ordering, and QoS
  at the port arbiters and as a scheduler class, with an age cap on both.
- One channel of 4 ranks x 16 banks, each row split into 8 sectors, with
  sector-exact activation and bursts of 1 to 8 beats.
- A budget of 32 sector activations per activation window, with a guard that
  keeps a wide ACT from starving behind narrow ones.
- Demand masks from ARUSER or the address, write masks from WSTRB and AWUSER.
- Read and write queues of 64 and 48 lines with write merging, read-after-write
  forwarding, read-modify-write for partial words and read coalescing.
- A 512-entry sector predictor indexed by the ARUSER signature, trained on
  follow-up misses through a 16-line history and decayed as lines leave it.
  Predicted words ride along only where the sectors are open or about to be.
- SECDED ECC on every beat, poison, scrub of corrected words, error logs and
  counters.
- Init, refresh with postponement, pull-in and a forced refresh that bounds
  every gap, idle power-down and self-refresh on a request and acknowledge
  handshake.
- APB4 registers for timing, modes, counters and interrupt. The C header is
  `sw/pv_regs.h`.
- Verilog-2005, written for one clock near 400 MHz on ASAP7, with a 1:4
  DFI-style PHY interface.

## Contents

The tree contains:

- the RTL of pv_top and its twelve units in `rtl/`, with the localparam
  include files and the C register header `sw/pv_regs.h`
- the specification (`doc/interface.rst`), the microarchitecture
  (`doc/design.rst`), the design review with its tests
  (`doc/design_review.rst`) and the known issues (`doc/known_issues.rst`)
- the top-level testbench with 431 tests in `dv/tests/top.list`, six unit
  benches with 102 tests, the bound checkers of every unit, the proofs of
  `dv/formal`, the Murphi models of the ordering rules in `model/` and the
  mutant table
- the synthesis and layout setup for the OpenROAD flow in `syn/`

Every figure below names the make target that measured it. The tree does not
meet several of the requirements' release criteria, and `doc/known_issues.rst` gives each with its
best figure: pv_sch is over its cell budget and missed its side of the
interface split on its own, `make pnr` has signed off only eight of the
twelve units under the constraints of `syn/unit.sdc`, pv_act among them after
the hold repair step `make -C syn eco-pv_act` (pv_sch, pv_port, pv_rdp and pv_wdp
have not been laid out to the end under them), and `make gls` has
not run on a netlist of the current RTL.

## Running

The tests and checks need Verilator 5.052, slang and Yosys with read_slang.
`make mutants` (in CI) needs SymbiYosys with Yices, and `make formal` needs
SymbiYosys with the Yices and Bitwuzla solvers. `make model` needs rumur,
which it installs through apt when it is missing. `make synth` and `make pnr`
run the OpenROAD flow scripts found through `FLOW_HOME`, and `make gls` needs
Icarus Verilog and the ASAP7 cell models and Liberty files of that flow.

Every target builds in `build/`. `JOBS` (4 by default) sets the compile jobs
of the top-level bench and the number of top-level tests run at once. The unit
benches build two at a time with two compile jobs each, whatever `JOBS` is.

| command | what it does |
|---|---|
| `make ci` | lint, elab and tests side by side, then the whole mutant table, with one summary line |
| `make lint` | Verilator `-Wall` and slang, with warnings as errors, over `rtl/pv_top.f` |
| `make test` | every unit test and every top-level test of `dv/tests/top.list`, then the summary line |
| `make tb-run TEST=smoke SEED=1` | one top-level test, after building the bench when needed. The plusargs of the test's line in `dv/tests/top.list` are not added |
| `make unit-build.bst unit-run.bst.random_stream` | one unit test, named `unit-run.<bench>.<test>`, with its log in `build/results`. The benches are que, rdp, sch, bst, pred and pwr, and `dv/unit/unit.mk` lists their tests. `unit-run` does not build the bench and reports FAIL when it is missing |
| `make test-depths` | pv_que, pv_rdp and pv_sch at the layout depths of their `PNR_PARAMS_<unit>` lines in `syn/Makefile`: Verilator `-Wall` and slang lint of each unit as the top, then its unit bench rebuilt in `build/unit_depths` and run, with logs named `depth_*` in `build/results`. Three sch tests that need the product's read queue are left out, and `dv/unit/unit.mk` gives the reason for each |
| `make elab` | Yosys elaboration checks for latches, loops and undriven nets |
| `make mutants` | every row of `dv/mutants/mutants.tsv`, run against its test in a copy of its bench, or proved equivalent, as in CI |
| `make coverage` | every unit and top-level test again with line, branch and cover-bin coverage in `build/cov`, then the figures of every unit after the waivers of `dv/coverage_waivers.txt`, outside CI |
| `make formal` | the 10 proofs of `dv/formal`, outside CI: pv_arb_rr at N=4, pv_fifo at depth 3 and 4, SECDED, the predictor, the open-sector and rank-closed properties of pv_bnk, the tRRD spacing of pv_act, and its activation window for rank 0 with tFAW and tRRD of at most 16 device clocks, with a cover that a full window of 32 sectors is reachable. No proof covers pv_sch |
| `make model` | the two Murphi models of `model/`, outside CI. `pv_order.m` models the scrub word that an uncorrectable re-read leaves empty. `pv_insert.m` picks freely, so it covers the WAR hold that now lasts a cycle longer, and it models no scrub and no write that waits while its entry sits in the pick register |
| `make synth` | ASAP7 synthesis in the OpenROAD flow of each unit on its own and then of pv_top, each timed at both corners, outside CI |
| `make pnr` | each unit laid out on its own in the OpenROAD flow, one after another, outside CI. pv_rdp is laid out with 32 read-buffer lines and pv_que with 16 read and 12 write queue entries and pv_sch with 8 and 6 (`PNR_PARAMS_<unit>` in `syn/Makefile`), every other unit at full size. The layout table in `doc/design.rst` gives each unit's last stage and figures |
| `make -C syn eco-<unit>` | hold repair at FF on a unit already routed by `make pnr`, rerouted incrementally and timed by `syn/pnr_report.sh` from `eco/` in the unit's layout build, outside CI (`doc/design.rst`, Layout) |
| `make -C syn ports DESIGN=<unit>` | the sender and receiver figure of every port group of a mapped unit, from which the interface split of `syn/unit.sdc` was chosen |
| `make gls NETLIST=<file>` | the check from unknown values in Icarus and the smoke test in Verilator on a mapped netlist of pv_top, outside CI. For the smoke test `make gls-flat` first rewrites the netlist as plain gates and flops |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| sequential full-mask reads, four ports, one rank | at least 90% of 25.6 GB/s | 99.9% | `make test` (top_perf_seq_s1) |
| single-sector activation rate against full-row mode, no ACT pick dropped | at least 2x | 2.29x, 0 of 5,664 ACT picks dropped, 1.03 sectors activated per request, no widening pair picked | `make test` (top_perf_act_s1) |
| one port alone, one-beat reads of a full line | at least 90% of 25.6 GB/s on the channel | 99.9% | `make test` (top_perf_one_port_s1) |
| one port alone, single-ID one-beat reads (ARLEN 0) to sequential lines | at least 0.9 R beats per cycle | 0.999 | `make test` (top_port_rate_beat_s1) |
| one port alone, single-ID full-line reads (ARLEN 1) to sequential lines | at least 0.9 R beats per cycle | 1.000 | `make test` (top_port_rate_line_s1) |
| mixed random reads and writes over four ranks, column picks dropped by the bundle stage | almost none, which the tests hold to at most 1% | 0 of 6,777 and 0 of 6,944 at the top level (channel utilization 53.4% and 54.0%), 0 of 14,563 in the unit bench with RMW and scrub reads | `make test` (top_mix_util_s1 and _s2, unit_sch_timing_random) |
| idle row-hit read, AR to command on the DFI | at most 6 cycles | 6 cycles | `make test` (top_latency_s1) |
| last PHY beat to RVALID | at most 4 cycles | 4 cycles | `make test` (top_latency_s1) |
| last PHY beat to RVALID, two bursts ending in one DFI cycle | at most 4 cycles | 4 cycles | `make test` (top_latency_b2b_s1) |
| idle controller, two reads of one line from two ports, one cycle apart, AR to command on the DFI | at most 6 and 7 cycles (the specification's) | 6 and 7 cycles | `make test` (top_latency_same_line_s1) |
| tCCD_S, tCCD_L and tRTRS of 1, last PHY beat to RVALID of the third burst ending in one DFI cycle | at most 5 cycles (the specification's) | 5 cycles, in 105 and 81 DFI cycles with three bursts ending, every word correct | `make test` (top_ret_min_spacing_s1 and _s2) |
| QoS class under contention, high-class port against low-class port | lower mean and maximum latency, every read within 4 x AGE_CAP (512 cycles at the test's AGE_CAP of 128) | mean 84.1 against 153.9 cycles, maximum 187 against 205 | `make test` (top_qos_class_s1) |
| clock at the slow ASAP7 corner | 400 MHz | 11 of 12 units meet their share of the interface split on their own, the smallest margin +14 ps (pv_act), pv_que +18 ps on the word flags that pass through it. pv_sch misses it on its bundle stage alone: -35.5 ps at SS (TNS -1,039 ps) at the product's depths, all 49 failing endpoints outputs of the bundle (`bnk_act_now` to `sch_cmd_valid` and `sch_cmd_addr`), against -39 ps (TNS -999 ps) before the capped mark that follows a request reaching the age cap and -376 ps (TNS -48,033 ps, from `que_rq_new` into `rdy_pre_free`) with that mark's first form. Mapped flat at its layout depths of 8 read and 6 write entries it has -196 ps from `bnk_pre_now` to `sch_act_valid` (TNS -5,868 ps), again only on outputs of the bundle. pv_top mapped whole had +303 ps at SS before placement (1,037,695 cells) on an earlier RTL | `make synth` (`make -C syn unit-<unit>`), `make -C syn unit-pv_sch`, `make -C syn unit-pv_sch PNR_DEPTHS=1`, `make -C syn synth-top` |
| mapped cells of pv_sch | at most 200,000 (its budget) | 360,449 mapped alone at the product's depths, 331,245 before the read hold of a capped write and the capped mark that follows a request reaching the age cap. 58,462 mapped flat at its layout depths | `make -C syn unit-pv_sch`, `make -C syn generic-pv_sch`, `make -C syn unit-pv_sch PNR_DEPTHS=1` |
| line and branch coverage of every unit | at least 90% of lines and branches, 95% of lines per unit | 100% of lines and branches of every unit after the waivers, 361 of 364 cover bins hit and 3 waived | `make coverage` |
| mutant table | every row killed or proved equivalent, at most two waived | 90 rows: 81 killed, 7 proved equivalent, 2 waived | `make mutants` (in CI) |
| mapped pv_top from unknown values in Icarus | every control output known after reset | 614 cycles checked after reset, 0 unknown control outputs, on the netlist of the RTL before the last changes of pv_bnk, pv_bst, pv_sch and pv_wdp (1,028,661 cells), not rerun on the current RTL | `make gls` (check from unknown values) |
| one top-level test on the mapped pv_top | passes | the smoke test passes on the netlist of the RTL before the last changes of pv_bnk, pv_bst, pv_sch and pv_wdp (1,028,661 cells), not rerun on the current RTL: 37 reads and 27 writes, 4,333 bytes checked, with the checkers of pv_bnk and pv_bst | `make gls` (smoke test) |
| clock after layout, setup and hold at the slow and fast corners | 400 MHz, no negative slack | under the current `syn/unit.sdc`, pv_pwr, pv_reg, pv_msk, pv_bnk, pv_que (16 and 12 entries), pv_bst, pv_phy and pv_act routed with no DRC violation and no negative setup or hold slack at SS or FF (worst +0.3 ps of setup at SS in pv_que, +1 ps in pv_bnk). pv_act met hold at FF only after the hold repair step (`make -C syn eco-pv_act`, +9 ps), having missed it by 3 ps in the flow. pv_que's layout ran under the earlier hold check of its through paths and was timed again under the current SDC. pv_sch at 8 and 6 entries, at its first attempt on an earlier RTL, was stopped in detailed routing and had -311 ps of setup at SS after global routing, on its bundle stage. pv_port, pv_rdp and pv_wdp have not been laid out under these constraints: their last runs were stopped by the machine's memory limit in detailed routing (`doc/design.rst`, Layout, and `doc/known_issues.rst`) | `make pnr` |

## Continuous integration

`.ci/run` installs those of the Debian packages that the checks use (make,
g++, python3, git, ccache and time) that are missing, checks that Verilator,
slang, Yosys, SymbiYosys and Yices are on the path, and runs `make ci` with
`JOBS` set to the number of cores. Every check leaves a log in `build/results` that ends in PASS
or FAIL, and the run ends with the line `N passed, N failed`. A check that
cannot run is counted as failed, whether a tool or file is missing, a table
row does not parse, or a step crashes or times out. Failures named at the head
of a bullet in `doc/known_issues.rst` are reported as known and do not fail
the run.

These checks run in CI:

- `make lint` and `make elab`
- every unit test and every top-level test of `dv/tests/top.list`, as in
  `make test`
- the lint and unit tests of pv_que, pv_rdp and pv_sch at their layout depths
  (`make test-depths`)
- every row of the mutant table `dv/mutants/mutants.tsv` (`make mutants`),
  which ends with a line counting the rows killed, proved equivalent, waived
  and surviving

These run outside CI:

- `make coverage` and `make formal`. Either joins CI as a step with its own
  log through `make ci CI_MORE="coverage formal"`. The coverage run builds
  every bench again with instrumentation, which the two-core CI time has no
  room for, and the proofs take a few minutes of processor time on top.
- `make model`, `make synth`, `make pnr` and `make gls`

Their last results, from 2026-12-22 to 2026-12-24:

| target | last result |
|---|---|
| `make formal` | on the current RTL, all 10 proofs pass, the longest in 156 s of wall time on two cores shared with other jobs |
| `make coverage` | on the current RTL passes: 100% of lines and branches of every unit after the waivers of `dv/coverage_waivers.txt`, no new waiver, 361 of 364 cover bins hit and the other 3 waived, in 1 hour 48 minutes with two jobs and no compiler cache on two cores shared with other jobs (`doc/known_issues.rst`, Coverage) |
| `make model` | on the current tree, `pv_order.m` passes (3,032,917 states, 461 s) and `pv_insert.m` passes (482,906 states, 553 s) on two cores shared with other jobs |
| `make synth` | the unit mappings ran on the current RTL: all but pv_sch meet 2.5 ns at SS under the interface split of `syn/unit.sdc`, pv_que by 18 ps on its through paths, pv_act by 14 ps and every other unit by 64 ps or more. pv_sch mapped to 360,449 cells against its budget of 200,000 (`make -C syn unit-pv_sch`), with -35.5 ps at SS from `bnk_act_now` through the command bundle, TNS -1,039 ps, every one of its 49 misses an output of the bundle, and +295 ps at FF. At its layout depths (`make -C syn unit-pv_sch PNR_DEPTHS=1`, 58,462 cells) it has -196 ps at SS from `bnk_pre_now` to `sch_act_valid`, TNS -5,868 ps, all 96 misses outputs of the bundle, and +215 ps at FF (`doc/design.rst`, Synthesis). Before placement each unit's worst hold at FF is the removal check of its reset port over an ideal net (-17 to -32 ps). `make -C syn synth-top` was not rerun: on an earlier RTL pv_top mapped whole to 1,037,695 cells with +303 ps at SS and -1.7 ps of hold at FF before placement |
| `make pnr` | under the current `syn/unit.sdc`, port delays from the reference pin: pv_pwr (+42 ps setup at SS, +29 ps hold at FF, 6 min), pv_reg (+43, +26, 12 min), pv_msk (+68, +28, 47 min), pv_bnk (+1, +34, 110 min) pv_que at 16 and 12 entries (+0.3, +27, 32 min), pv_bst (+27, +29, 29 min), pv_phy (+34, +8, 54 min) and pv_act (+12, +9 after `make -C syn eco-pv_act`, 96 min and 20 min) routed with no DRC violation and no negative slack at either corner. In the flow alone pv_act missed hold at FF by 3 ps on the input `sch_starve[2]`. pv_que ran under the earlier hold check of its through paths, where it missed hold at FF by 11 ps, and its figures are the routed netlist timed under the current SDC. Its first attempt, on the RTL before the view was restructured, missed by -26 ps of setup at SS and -10 ps of hold at FF. With the earlier port clock of fixed latency pv_pwr, pv_reg and pv_bst missed hold at FF by 41, 6 and 21 ps. pv_sch at 8 and 6 entries was stopped in detailed routing at its first attempt, on an earlier RTL, with -311 ps of setup at SS after global routing (TNS -36,277 ps) from `bnk_act_now` through the bundle stage. pv_port, pv_rdp and pv_wdp were not laid out under these constraints: their last runs were stopped by the machine's memory limit in the first pass of detailed routing, beside testbench builds. Run times are on a machine that also ran CI and testbenches |
| `make gls` | not rerun on the current RTL. On the pv_top netlist of the RTL before the last changes of pv_bnk, pv_bst, pv_sch and pv_wdp (1,028,661 cells), the check from unknown values passes (614 cycles after reset, no unknown control output, 84 s compile at 11.7 GB, 5 min run), and the smoke test passes, built from the netlist rewritten as plain gates and flops (11 min to verilate at 9.4 GB, 12 min to compile with three jobs, 2 s run). Both also pass on the netlist of tree 1edf78d and on the pv_reg netlist (`GLS_UNIT=pv_reg`) |

The details are in `doc/known_issues.rst` and `doc/design.rst`.

A mutant row is applied to a copy of the repository, never to the product.
`scripts/mutants.py` makes one copy for each bench that the table names and
puts all of that bench's rows into it. In each row's line, the smallest
expression around the changed tokens that is delimited on both sides (by
brackets, an assignment, a comma, `?` or `:`) becomes
`((pv_mutant_pkg::active == <id>) ? (<mutated>) : (<original>))`. The package
exists only in the copy and reads `+MUTANT=<id>` before time zero. Both arms
of `?:` take their width from the context, as the original expression did, and
the delimiters keep the operator precedence of the mutated line. The bench is
built once, with the product's options, and every row's test then runs with
its own row chosen. Each test first runs in the copy with no row chosen and
must pass there, so a copy that does not behave as the product fails its rows
rather than killing them. A row whose line is a generate loop header or a
parameter cannot be chosen at run time, and a row whose expression overlaps
that of an earlier row cannot share its copy. Each gets a copy of its own,
compiled at -O0 (`--copies` gives every row one, as the runner did before). A build error
or a wall-clock time-out fails the row and is never a kill. A failure of the
testbench's own cycle watchdog is a kill.

### CI time

The requirements aim CI at half an hour. We hold `.ci/run` to 90 minutes on
two cores and 45 minutes on eight, inside the CI limit of 120 minutes.

The two-core figure was measured with
`HOME=$(mktemp -d) taskset -c 2,3 bash .ci/run` on a clean clone of the tree
before its last document commits, with nothing heavy on the other cores.
It took 59.5 minutes and ended with 702 passed and 0 failed: lint, elab, 102
unit tests, 431 top-level tests, the lint and unit tests at the layout
depths, the runner and the 90 rows of the mutant table (81 killed, 7 proved
equivalent, 2 waived) in 35.2 minutes. An earlier tree with 73 rows took 65.7 minutes
on two cores with nothing else running, so we keep the 90-minute limit. On
all eight cores an earlier tree took 25.1 minutes. The figures come from
`build/ci_times.txt`. Processor time is user plus system time. Lint, elab,
the depth checks and the two bench builds run side by side, so their wall
times overlap.

| stage | wall time, two cores | processor time |
|---|---|---|
| lint | 2.5 min | 0.8 min |
| elab | 1.6 min | 0.6 min |
| unit benches, build | 7.7 min | 6.1 min |
| layout depths, lint, build and tests | 13.4 min | 7.7 min |
| top-level bench, build | 11.3 min | 6.9 min |
| unit tests | 4.0 min | 4.3 min |
| top-level tests | 11.3 min | 21.8 min |
| mutants (90 rows) | 35.2 min | 57.9 min |
| whole run | 59.5 min | |

### Mutant table

`dv/mutants/mutants.tsv` holds deliberate test bugs, one-line faults in the
RTL, each with the test that must fail on it. Its status column says how a row
is judged:

| status | passes when |
|---|---|
| `test` | the row's test fails with the row chosen. A survivor fails the run unless `doc/known_issues.rst` lists it |
| `proof` | the equivalence proof in the row's proof column passes. The row is not simulated |
| `waived` | always. A survivor is counted as waived, and at most two rows may be waived |

The whole table but row 104 ran in the two-core CI measurement above: 89
rows in 29.0 minutes, 80 killed, 7 proved equivalent (rows 16, 42, 47, 55,
70, 80 and 84) and 2 waived (rows 11 and 21). Row 96 was retired with the
dead lines it faulted. Rows 87 to 89 fault the out bit
of a write entry, the readiness compare of the pick and the rest rule of a
read join, and each is killed by a unit test written for that rule. Before rows 79 to 86 were added,
the 65 rows of the table ran in one `make mutants` on the schema copies and
gave exactly the verdicts that their one-row copies had given before, and
rows 36 and 78, which had not run since their last change, were killed.
`doc/known_issues.rst` gives each proof and both waivers with its reason.

Rows 79 to 85 bring back rows 9, 18, 19, 25, 43, 49 and 54, which had left
the table while they survived or did not build, when their lines were
reworked or their files removed. Each carries its old fault on the line that
now does the same job, and its note names the old row. Rows 35 and 38,
planted bugs of the pv_bnk checker, come back as row 86 on the mask that an
ACT now takes from its bank's latch, and the fault of row 31 is that of row
37 on the rank-switch gap. Rows 7, 24 and 44 left with their lines after they
had been killed. The line that gave row 19's ACT phase its default is gone,
and the winner's phase is now an AND-OR with no default, so row 81 ORs all
ones into the chosen phase, which gives phase 3 as the old default did. The
faults of rows 36 and 37 were moved onto the reworked lines of the issue gate
and the rank-switch gap, and the line numbers of rows 36, 46, 47 and 50
follow their moved lines. No fault in the table was redrawn or rewritten to
lose a survivor.

Rows 90 to 93 fault the bundle stage of pv_sch: the ACT winner's latch read
from its entry, the PRE-first order of a widening pair, the pair's fallback
when it does not fit, and the row test of the PRE mask's latched words. Rows
91 to 93 are killed by the top-level tests `latch_pair_phase`, `latch_pair_fit`
and `latch_own`, which are written apart from that RTL. Run against
`unit_sch_timing_random` and `unit_sch_open_sector_random` instead, row 91
is killed by the first and rows 92 and 93 survive both. When the bundle
stage was rewritten, rows 12, 30 and 48 moved their faults onto the lines
that now place the PRE, place the ACT and open the PRE, and rows 12, 30, 48,
51 and 90 were run (`scripts/mutants.py run --rows 12,30,48,51,90`) and
killed.

Rows 94, 95 and 97 to 102 put back the faults that the latest fixes removed,
one row for each fix, on the line that now carries it. The guard release of row 94 is
faulted at the write-queue pick's port in pv_sch, because pv_sch_pick no
longer has the queue's valid bits. Row 99 keeps the drop of a PDE sequence for
a burst and removes only its drop for a queued request. The line of row 102
occurs three times in `rtl/pv_reg_apb.v`, so the runner cannot find it by its
text once it moves, and its line number must then be set by hand. Run on their
own (`scripts/mutants.py run --rows 94,95,97,98,99,100,101,102`), each was
killed by the check written for its fix. None of the eight tests was in the
table before, so CI
gains both runs of each test, the one with no row chosen and the one with the
row. The three benches were already built for other rows, so no build is added.

Row 103 puts back the fault of a row whose request reaches the age cap after
the row's PRE or ACT, which the capped mark then missed. Run on its own
(`scripts/mutants.py run --rows 103`), it was killed by its new test.

Row 104 holds reads for a capped write from its ACT on again, rather than
from when its bank allows the WR. Run on its own (`scripts/mutants.py run
--rows 104`), it was killed by `top_refresh_busy_random_s12`, which finds a
REF interval with no RD or WR.

| row | fault | test | killed by | run with the row, s | run with no row, s |
|---|---|---|---|---|---|
| 94 | starvation guard present from the queue's valid bits | `unit_sch_guard_write_held` | `a_guard_released` | 0.2 | 1.2 |
| 95 | lost fill completes only the words of its RMW read | `top_rmw_lost_merge_s1` | `a_lost_fill_complete` | 0.9 | 7.1 |
| 97 | uncorrectable re-read fills an empty scrub word | `top_scrub_reread_ue_s1` | `a_poison_written` | 1.1 | 1.5 |
| 98 | gap claim without `gap_block_next` | `unit_pwr_ref_off_claim` | claim check of the bench | 0.2 | 0.3 |
| 99 | PDE sequence kept with a request queued | `unit_pwr_pd_requests_at_entry` | idle check of the bench | 0.2 | 0.2 |
| 100 | self-refresh exit wait ends with the rank timers | `unit_pwr_sr_ack_after_txs` | tXS check of the test | 0.2 | 0.2 |
| 101 | `phy_err_event` masked by `phy_rd_pause` | `top_phy_cnt_flush_s1` | `a_event_every_error` | 1.1 | 1.4 |
| 102 | acknowledge synchronizer also reset by the core reset | `top_reset_cross_core_s1` | `a_pclk_inputs_sync` | 0.6 | 3.0 |
| 103 | capped mark set only by the capped bit of the row's PRE or ACT | `unit_sch_capped_after_open` | check of the test, pick model | 1.0 | 1.1 |
