Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, probes or reasoning. Each line gives the
reason. ``make test`` runs every failing test listed here and reports it as
known, so it does not fail CI. Only a name at the head of a bullet counts.

Failing tests
-------------

No test of the lists fails.

Surviving mutants
-----------------

CI runs every row of ``dv/mutants/mutants.tsv`` through ``make mutants``.
A row of status ``test`` that survives its test fails the run unless it is
listed here. Rows of status ``proof`` run their equivalence proof instead of
a test, and a row of status ``waived`` passes whether or not it is killed.

Seven rows are proved equivalent, and their proofs run in CI:

===  ====================================================  ===============================================================
row  fault                                                 proof
===  ====================================================  ===============================================================
16   default word index of the CE log in pv_rdp            ``make -C dv/formal/mutant16``
42   reset value of the delivered mask in pv_msk_hist      ``make -C dv/formal/miter induct-42 GUARD=hist_valid_s5``
47   cost of an ACT with no latched mask in pv_sch_rdy     ``make -C dv/formal/miter prove-47``
55   reset value of the UE log's line in pv_rdp            ``make -C dv/formal/mutant16 valid ROW=55``
70   reset value of the PRE winner's index in pv_sch_sel   ``make -C dv/formal/miter induct-70 GUARD=pick_pre_valid``
80   word loop of pv_wdp one word past the top             ``make -C dv/formal/miter equiv-80``
84   row bit loop of pv_sch_st one bit past the top        ``make -C dv/formal/miter equiv-84``
===  ====================================================  ===============================================================

The default CE word index of row 16 is used only when no word has a
corrected error, and then the log is not loaded. The mutant16 harness proves
the two error-event blocks equal by abc pdr and by k-induction (yices, depth
4), with a cover check that a logged corrected error is reachable. Row 42's
mask is read only with its valid, which resets to zero. The k-induction
(yices, depth 2) pairs every register of the two copies of pv_msk_hist, the
row's register only while ``hist_valid_s5`` is set, and proves the outputs and
the pairs equal. Row 47 costs an ACT with no latched mask as zero sectors
instead of eight, but the cost is kept as sectors minus one in three bits, so
both give seven. The pdr run proves the whole of pv_sch_rdy equal to the
mutant, and the same miter finds row 46 not equivalent at step 1. Row 55's
line register shows on ``rdp_ue_line`` until the first uncorrectable error,
but pv_reg_file loads the line and info only with ``rdp_ue_valid``, so the
harness compares the valids always and each line and info only under its
valid (pdr and k-induction, depth 4). The same miter comparing every output
fails at once. Row 70's index is loaded in every cycle after reset, so its
reset value lasts one cycle, in which ``pick_pre_valid`` is low. The
k-induction (yices, depth 2) pairs the 32 registers of the two copies of
pv_sch_sel and compares the index, as register and as output, only while
``pick_pre_valid`` is set. That every reader of the index uses it only with
a PRE in the pick register or on the bundle was found by reading pv_sch_out,
pv_sch_st and pv_bnk, not by a proof.

Row 80 runs the word loop of pv_wdp to ``PV_WORDS``, which adds a ninth word
to every write-queue entry. That word reads the bytes of word 0 of the next
entry and drives the same output bits, so each extra driver repeats an
existing one, and the ninth word of the last entry falls outside both
vectors. Verilator stops the build on SELRANGE and MULTIDRIVEN. Built with
both warnings waived for that copy only, the row survives
``top_rand_mix_s1``. ``equiv-80`` pairs every register and memory bit of the
two copies of pv_wdp by name and proves all 38,115 pairs, outputs included,
equal one step on from equal pairs (Yosys ``equiv_simple``, 21 minutes on a
loaded machine). The whole-module miter (``row-80``) fails at step 1 only
because the write-data RAM starts with free contents in each copy.

Row 84 runs the loop over the bits of the looked-up row in pv_sch_st to bit
16 of a 16-bit row. Verilator stops on SELRANGE and MULTIDRIVEN and slang
rejects the indices, so the row cannot be simulated as written. A copy built
with those two warnings waived folds the write to ``row[16]`` onto ``row[0]``
and fails ``unit_sch_timing_random``, but that is not the row's circuit. Yosys
drops the assignment out of range, as the language does, and ``equiv-84``
proves the two copies of pv_sch_st equal (9,127 of 9,127 cells by
``equiv_simple`` on the current RTL). An abc pdr run of the same pair was stopped undecided
after 16 minutes.

Two rows are waived, the most the table allows. Row 21 sets the reset value
of the beat enables of pv_wdp's write-back stage, which are read only with
``wdp_wb_valid``, itself reset low. Row 11 moves the refresh rotation pointer
of pv_pwr_ref at every other command of the refresh sequencer instead of at
REF. A bounded miter against the mutant (``make -C dv/formal/miter row-11``,
smtbmc with yices) fails at 8 cycles: with every rank past the gap limit,
after a REF to rank 1 the product refreshes rank 2 next and the mutant sends
PREA to rank 0. The row is therefore not equivalent, but the difference is
only which due rank is refreshed first, and the specification leaves that
order free. It gives only per-rank rules (one REF every tREFI on average, no
gap above 9 x tREFI, the forced refresh first). The row survives
``top_pwr_ref_rotation_s1`` and the seven tests of the pwr unit bench, and a
trial bench with four mostly busy ranks at tREFI 128 to 200 found no broken
rule, so we have no test from the specification that can fail it. That trial
ran below the lowest tREFI of the specification for its timing. A later seed
sweep of ``pwr_ref_rotation`` at 128 nCK broke the owed-refresh and 9 x tREFI
rules at seeds 11 and 12, and at 146 nCK at 19 of seeds 1 to 24, because the sequence could wait on a forced rank still inside
tRAS while other forced ranks were closed. The sequence now takes a forced
rank only once it reads closed, and the test runs at 146 nCK and passes
seeds 1 to 24.

Row 2 (the read-entry reservation of pv_que also made without a read in the
entry-write stage) is killed by ``unit_que_rq_last_entry``, which fills the
read queue with no column command and offers the last read after the
insertion stages have gone idle. The mutant turns that read back once while
an entry is free. Rows 40 and 41 are killed by ``top_pred_off_s1``
(assertions ``a_one_line`` and ``a_empty_when_off`` of the predictor
checker). Of the rows drawn for the
reworked scheduler, bank state, read return and port, rows 46, 48, 50 to 53,
56 and 57 are killed. Row 46 is killed by ``unit_sch_seq_read_bandwidth``,
where sequential full-line reads reach half of the data bus. Rows 58
to 65 were drawn for the two-burst read return and its hold stage of two. All
eight are killed by ``unit_rdp_random_traffic``.

Rows 79, 80, 82 and 85 put the faults of rows 9, 18, 25 and 54 on the lines
that now do their jobs. Row 79 is killed by ``unit_pwr_idle_pulls_in`` and
row 82 by ``top_port_rate_arrived_s1``, which checks that a port sends one R
beat a cycle once every line of its ID has arrived. Row 54's line is the line
of row 58, so row 85 repeats row 58 and is killed by
``unit_rdp_random_traffic``. Row 80 is proved equivalent (above).

Rows 81, 83 and 84 put the faults of rows 19, 43 and 49 on the lines that do
their jobs now. Row 81 gives the ACT winner phase 3 in pv_sch_sel, where the
two queue winners meet, as the all-ones default of row 19 did in the old pick.
The per-queue winner fields are now one AND-OR per bit with no default, so the
row ORs all ones into the chosen phase. It is killed by
``unit_sch_timing_random``, whose pick model fails from cycle 6. Row 83 makes
an ACT with no latched mask open no sectors in the bank status of pv_sch_st.
Under row 43 the wrong sectors lasted one cycle, because the readiness then
read the status from pv_bnk every cycle. The status is now kept per request,
so a read queued across such an ACT sees its bank open with none of its
sectors and takes a PRE. ``unit_sch_unlatched_act_hits``, the row's test,
queues reads before and after an ACT to a bank with no latched mask and
expects one ACT and no PRE in each of its 16 rounds, and every round fails.
``unit_sch_bank_status_races`` fails on the same PRE after a PREA and after a
REF. ``unit_sch_pick_model_random`` passes with the
row, because its pick model reads the readiness from the design. Row 84 is
proved equivalent (above).

Rows 67 to 73 were drawn for the per-queue pick: five in the queue choice,
the guard and the tRRD tables of pv_sch_sel, one in the per-candidate sets of
pv_sch_pick and one in the age pick of pv_sch_win. Row 72, the tRRD_S table
filled with the wrong sign, is killed by ``unit_sch_act_applied_once``. Row 68, the ACT placed a phase after the column command when
their phases differ instead of when they match, survived
``unit_sch_act_behind_col_phase3`` and is killed by
``unit_sch_act_applied_once``, which fails on any dropped ACT pick. Row 66,
the refresh credit started at the end of init, is killed by
``unit_pwr_staggered_init``.

Rows 67 (the guard never released), 69 (a guard taken only when both queues
have an ACT winner) and 73 (the age pick inverted) twice ran out of wall-clock
time. The sch bench then had only a whole-test limit of 400,000 cycles, which
a copy compiled at -O0 does not reach in 300 s. The bench now ends a test at
the first of these:

- no command for 4,096 cycles with a request queued and the issue gates open,
  four times the longest wait that tRFC or tXS can set at 4,095 nCK,
- a request queued for 6,000 cycles (``ISSUE_BOUND``),
- the test's fixed stimulus plus 12,000 cycles,
- 1,000 errors.

Row 67 is now killed by ``unit_sch_wide_act_behind_narrow``, whose pick model
fails from cycle 73, and the test ends at 1,000 errors in cycle 1,072. Row 69
is killed by the same test, where no ACT is picked and the pick model fails
from cycle 6. A run before the error limit ended it at the hang watchdog, with
no command for 4,096 cycles. Row 73 is killed by ``unit_sch_tier_masks``,
where the first opening read does not issue in 2,000 cycles and the hang
watchdog ends the test in cycle 4,100. Row 71 (every live candidate usable whatever the
bank in the pick register, the issue gate and the rank claim) survived
``unit_sch_update_stop_both_queues``, because the bundle stage still drops
every pick while issue is stopped. It is killed by
``unit_sch_pick_model_random`` (seed 1) through ``a_col_open`` and the pick
model, which is now its test. Every sch test passes with the new limits.

Rows 74 to 78 each remove one fix of the pick review (items 21 to 25 of
``design_review.rst``) and were first run one at a time against the item's own test.

===  ====  =============================================  ====================================  ========
row  item  fix removed                                    test                                  result
===  ====  =============================================  ====================================  ========
74   21    the guard's own hold of its rank               ``top_pick_guard_write_mode_s1``      survived
74   21    the guard's own hold of its rank               ``unit_sch_wide_act_behind_narrow``   killed
75   22    turns between two capped winners               ``top_pick_capped_turns_s1``          survived
75   22    turns between two capped winners               ``unit_sch_capped_turns``             killed
76   23    admission of a capped request over budget      ``top_pick_wide_act_guard_s1``        killed
77   24    each candidate's column phase (0 assumed)      ``unit_sch_rank_switch_phases``       killed
78   25    the check of the column winner's last phase    ``top_perf_act_s1``                   survived
78   25    the check of the column winner's last phase    ``unit_sch_act_behind_col_phase3``    killed
===  ====  =============================================  ====================================  ========

``top_pick_guard_write_mode_s1`` is weak for the rank hold of item 21. Every
rank-0 ACT in that test costs eight sectors, as the probe does, so no other
rank-0 ACT fits while the probe's window bit is clear, and act_hold already
keeps the rank closed while the probe fits in no phase. The test needs
narrower ACTs to rank 0 to show the hold. The pick model of
``unit_sch_wide_act_behind_narrow`` catches the fault, so row 74 runs against
that test. ``unit_sch_guard_either_mode`` has narrower ACTs and was not run
against row 74.

``top_pick_capped_turns_s1`` is weak for the turns of item 22. Without them
its reads still end within its bound of 4 x ``SCHED.AGE_CAP`` (worst 43
cycles against 64), so the test does not show that a capped read gets every
other turn. ``unit_sch_capped_turns`` bounds the wait at 30 cycles and fails.
Row 76 is killed by the response watchdog of the top-level bench, because the
probe never gets its ACT. ``top_perf_act_s1`` measures a rate and does not
show the fix of item 25. Without it the test dropped 17 of 5,735 ACT picks,
which its limit on dropped column picks did not count, and the rate ratio
was 2.32 against the limit of 2. Its list line now also sets a limit of zero
dropped ACT picks, and ``top_pick_act_behind_col_s1`` checks the item's case
at the DFI. Row 78 has not been run against either since.

Missed targets
--------------

The clock target is 2.5 ns at the slow ASAP7 corner. ``make synth`` maps each
unit on its own with ``syn/unit.sdc``, which splits every net between two
units into a sender and a receiver share of the period less 250 ps of wire
(``design.rst``, Interface timing split).

- pv_sch misses its budget of 200,000 cells after two attempts. The first
  mapping of the per-queue pick gave 322,918 cells on its own and 317,122
  inside pv_top. The second, with the read class and the tRRD phase joined
  into per-bank codes, gave 295,766 inside pv_top. With the queue view from
  the entry flops the unit mapped to 294,214 cells on its own and 294,496
  inside pv_top, its best figure. After the pick loop was shortened it mapped
  to 295,633 cells on its own (``make -C syn unit-pv_sch``, submodules kept)
  and to 294,075 inside pv_top (``make -C syn synth-top``). The clock target
  comes before the budget, so the timing work on pv_sch's split took the cells
  it needed: the late PRE bit per candidate (13,210 more), the per-tier age
  order (3,744 fewer) and the bundle stage that reads the winners' status and
  places every command one-hot (17,804 more). The unit now maps to 331,245
  cells on its own (``make -C syn unit-pv_sch``). The read hold of a capped
  write, which takes a flag per rank from the write-queue pick, and the
  capped mark that follows a request reaching the age cap after its row's
  PRE or ACT then took it to 360,449 cells on its own (``make -C syn
  unit-pv_sch``). Most of the picks' cells are the selects
  of the per-bank codes by each candidate's bank, and the ways left to shrink
  them lengthen the pick loop.
- pv_sch misses its side of the interface split on its own after two
  attempts at the bundle stage, by -35.5 ps of setup at SS (TNS -1,039 ps,
  ``make -C syn unit-pv_sch``, 360,449 cells), from ``bnk_act_now`` through
  the command's placement to ``sch_cmd_valid``. All 49 failing endpoints are
  outputs of the bundle stage (``sch_cmd_addr``, ``sch_cmd_rank`` and
  ``sch_cmd_valid``), and every path that ends at a flop meets, with +295 ps
  of setup at FF. The mapping before the capped mark that follows a request
  reaching the age cap had -39 ps (TNS -999 ps, 41 endpoints, 331,245
  cells), and the mappings before it -60 and -104 ps on the same stage. The
  first form of that mark took the fit from this cycle's queue view, with
  the read queue's new-entry pulse in it, and had -376 ps (TNS -48,033 ps,
  252 endpoints, 360,463 cells), 173 of the misses from ``que_rq_new``
  through the mark into ``rdy_pre_free`` and ``bank_lat_capped_q``. The pick
  and every other output of the bundle meet their shares. Mapped flat at its
  layout depths of 8 read and 6 write entries (``make -C syn unit-pv_sch
  PNR_DEPTHS=1``, 58,462 cells) it misses by -196 ps at SS (TNS -5,868 ps)
  from ``bnk_pre_now`` through the bundle to ``sch_act_valid``, on all 96
  failing endpoints outputs of the bundle stage. ABC drives that output at
  the end of a chain of five buffers that also feeds the unit's own copies
  of the issued commands. The same mapping gave -168 ps before the last
  change, with the bundle's RTL unchanged. The bundle closes a one-cycle
  loop with pv_bnk's timers (``design.rst``, Synthesis).
- pv_que meets its side of the split on its own with 18 ps at SS
  (``make -C syn unit-pv_que``, 79,779 cells), from ``wdp_word_any`` through
  one AND gate to ``que_wq_mask``, a path that the split leaves 40 ps. A
  single gate cannot be shortened in the RTL. Every unit but pv_sch meets its
  split on its own, pv_act by 14 ps (``design.rst``, Synthesis).
- pv_act maps to 49,873 cells (``make -C syn unit-pv_act``, +14 ps at SS)
  against its first figure of 32,541, which is its budget. The window-fit
  codes are registered, formed a cycle ahead from the six oldest window
  entries of each rank, so that ``act_fit_now`` leaves a flop for the late
  bundle stage, which took it to 41,796 cells. The issued ACT now selects
  precomputed tRRD loads and window shifts in the last gates, which takes
  the path from ``sch_cmd_addr`` from 1,408 to 986 ps and adds 8,077 cells.
- pv_bst maps to 17,889 cells (``make -C syn unit-pv_bst``, ``design.rst``,
  Synthesis) against its first figure of 12,037, which is its budget. The
  class timers now load from tables of stepped sums, so that the issued
  command reaches them through a decode and a select, which the late bundle
  stage needs.
- pv_top met the clock before placement on an earlier RTL but has not been
  laid out. Mapped whole with pv_sch inside (``make -C syn synth-top``,
  1,037,695 cells, before the last change of pv_wdp and every change since),
  its clk group had +303 ps of setup slack at SS and -1.7 ps of hold at FF
  on the write stage of pv_rdp into a read-buffer macro, which hold repair
  after clock tree synthesis is left to fix. The mappings before had -1,448,
  -716 and -311 ps. Wires between units are not modelled, so the figure holds
  only with the units placed close to their neighbours. ``synth-top`` has not
  run on the current RTL or with the reset release timed.
- ``make pnr`` has signed off only pv_pwr, pv_reg, pv_msk, pv_bnk, pv_que
  (at 16 and 12 entries), pv_bst, pv_phy and pv_act under the current
  ``syn/unit.sdc``, with no negative setup or hold slack at SS or FF and no
  DRC violation (``design.rst``, Layout). pv_bnk keeps 1 ps of setup at SS
  and pv_que 0.3 ps, on ``que_wq_ready``. pv_que's layout ran under the SDC
  that still checked its through paths for 20 ps of hold inside the unit,
  where it missed by 11 ps at FF. Its sign-off is that routed netlist timed
  under the current SDC, which leaves the hold of a through path to the
  sender and the receiver. pv_act missed hold at FF by 3 ps in the flow, on
  the input ``sch_starve[2]``, and meets it with +9 ps only after the hold
  repair step ``make -C syn eco-pv_act``, which is not part of ``make pnr``.
- pv_port, pv_rdp and pv_wdp have not been laid out under the
  current constraints. Their last runs of ``make -C syn pnr-<unit>``, one at
  a time beside testbench builds and mappings, were each stopped by the
  machine's memory limit in the first pass of detailed routing (at 15.9,
  18.2 and 20.4 GB of the flow's own peak), with no figure.
- pv_sch at 8 and 6 entries (62,242 cells placed at 41%), at its first
  attempt, on its RTL before the capped mark was formed per bank and before
  the read hold of a capped write waited for its bank, reached detailed routing and was stopped
  there without a figure. After global routing it missed setup at SS by
  311 ps (TNS -36,277 ps, the flow's own timing) from ``bnk_act_now``
  through the bundle stage to ``sch_cmd_addr``, the stage that misses in
  the unit's mapping, with +30 ps of hold. Their figures below are from the earlier
  constraints.
- pv_rdp at 32 lines and pv_port were laid out (``make pnr``) only under
  the earlier constraints, with minimum input and output delays of +125 ps,
  where the sender's and the receiver's hold budgets did not agree, and false
  paths on the reset ports. pv_rdp routed there with no negative slack. These
  are the best figures of both units, not a sign-off.
- pv_port's first try routed with no DRC violation and +37 ps of hold but
  missed setup by 35 ps (TNS -7,147 ps), from ``rdp_lrd_ready`` into the
  read-buffer data flops, which the grant reaches through about 17 cells of
  control logic and a buffer tree of fanout 35. A second try needs the grant
  moved to the end of that select.
- pv_que, pv_rdp and pv_sch have not been placed at full size.
- pv_que's through ports are left without port buffers in its layout, and
  ``syn/unit.sdc`` gives no driving cell or load, so they are timed with an
  ideal driver and no load. pv_rdp's four paths from ``port_lrd_valid`` to
  ``rdp_lrd_ready`` kept the common settings.

Verification not closed
-----------------------

- An update stop holds every command, the forced PREA and REF of pv_pwr
  included, so a stop inside the forced-refresh window adds its length to the
  forced refresh. The specification's lowest tREFI allows one stop before the
  PREA and one before the REF, of max(RDLAT, WRLAT) nCK each. The pwr bench
  drives its stops itself, and ``unit_pwr_claim_random`` keeps them to 16
  cycles, because stops of 40 cycles at tREFI 225 missed 9 x tREFI by 3
  cycles. No test shows that a drain at the top stays within max(RDLAT,
  WRLAT) nCK, nor that no third stop falls in the window.
- Twelve top-level tests refresh at a tREFI below the specification's lowest
  value for their timing, for more refresh load: ``pwr_ref_rotation`` (146
  against 246 nCK), ``cov_ref_credit`` (240 against 312), ``ref_force_hit``
  (160 against 246), ``race_ref_dense`` (160 and 200), ``race_sr_queued``,
  ``rev2_refgap``, ``pwr_pd_refresh``, ``pwr_self_refresh``,
  ``cov_pwr_update``, ``inv_ref_power``, ``ref_en_clear_forced`` and sets 1
  to 3 of ``capped_row_keep`` (189 and 321 against 400 to 443). They pass, so
  their 9 x tREFI check asks more than the specification promises there. The
  figures are those of each test's timing at init.
- The lowest tREFI is worked out for one rank at a time. When several ranks
  fall due together, the sequencer issues their PREAs and REFs one command a
  cycle, and a power-down sequence of another rank that is waiting out its
  tRP holds the sequencer, so a forced REF can come later than the
  derivation allows. ``refresh_busy_low_trefi`` and ``refresh_busy_random``
  load one rank and leave the other three idle. ``refresh_progress`` seeds 9
  to 16 load all four ranks, at 1.0 to 1.3 times the lowest tREFI, and pass.
- A busy rank takes one forced REF every tREFI, so the lowest tREFI must hold
  the forced sequence and one ACT with its first RD or WR. Between the former
  lowest value, which covered only the forced sequence, and the present one a
  busy rank can be starved even where a RD would fit between two single
  refreshes (``refresh_progress`` seed 35 drawn from the former value: tRFC +
  tRCD + tRTP + tRP is 485 nCK at tREFI 536). Issuing the owed refreshes back
  to back would let such a rank make progress, and is not built.
- When an UPDATE changes tXS during the self-refresh exit, the wait keeps the
  value in force when the last SRX was decided, and ``a_sr_ack_xs`` checks
  that value (``unit_pwr_txs_raised_in_exit``). The specification does not say
  which value applies to the acknowledge.
- The device model checks a pair of commands across an update against the
  smallest value in force between them, which for one update is the smaller
  of the old and the new value. With two updates or more inside one pair it
  takes the smallest of all of them, where the specification names only the
  old and the new value. The refresh interval and the refresh credit use the
  tREFI in force at the check, because the rule of the smaller value fits
  minimum distances only. No test changes tREFI under traffic.
- The ``update_*`` tests count the pairs that only an older, smaller value
  allows, and each fails when a rule of its group has none. ``update_init``
  does not ask this of a raised tZQ, because no rank gets a command until
  tZQ has passed after the last ZQC, and ``update_all`` asks it of no rule.
  A pair across a lowering update cannot be counted this way, so no test
  shows which of the two values the controller used for it.
  ``update_column`` plants a pair after every update that lowers its group,
  for tWTR_L, tWTR_S, tRTW and tCCD_L in turn, three of each a run. A pair
  starts only once its rank has pulled in all 8 refreshes, because a REF
  pulled in between the two commands held the second past the raised value.
  On seeds 1 to 16 (``make tb-run TEST=update_column SEED=n``) every planted
  pair was counted, and the fewest pairs of a run were 3 for tRTW and 4 for
  tCCD_L. The counts of tCCD_S and tRTRS still come from the random traffic.
- pv_phy flags a burst as lost when its last beat shares a DFI cycle with an
  error in another burst's lanes, or when it is the third burst held back a
  cycle. Whether that fits "has not received its last beat" is open, and no
  test covers it.
- A write merged into a scrub entry while the entry's scrub re-read is in
  flight has its partial words stored poisoned when that read is lost,
  although the read did not carry them. This follows the rule for a lost RMW
  read, and the reference model expects it.
- ``wkind_random`` checks what a lost RMW read leaves in the write queue and
  in DRAM, through the reads after each round and the DRAM check at the end.
  The reference model puts into the lost entry every partial write that its
  AW and B allow there. A write accepted before the line's last WR and
  answered after it may have gone out with that WR or sit in the lost entry,
  so its word is accepted either poisoned or clean. Seeds 1 to 16 lose the
  fills of 23 to 59 partial words that the model is sure of and of 12 to 44
  that it is not.
- In a sweep of 270 seeds, ``guard_release`` at AGE_CAP 128 came to 2,043
  cycles from handshake to response at seed 166, against the test's own
  bound of 2,202. The specification gives no bound for that load.

- ``reset_cross_core`` and ``reset_cross_apb`` failed on the crossing of
  pv_reg before its resets were synchronized only through the assertions of
  ``pv_reg_chk`` that the state machine's inputs change at a ``pclk`` edge and
  the write enables at a ``clk`` edge. A zero-delay simulation cannot show
  two flops taking one asynchronous edge differently, so their outcome checks
  and those of ``reset_offsets`` passed on that design as well.
- ``guard_release`` at seed 2 (AGE_CAP 128) did not reach the hang on the
  design before the guard was released for a request that is no candidate.
  Seeds 1 and 3 and ``guard_release_seq`` did.
- The specification bounds the latency of a lone read only. The latency
  bounds of ``guard_release`` and ``capped_row_keep`` and the gap bound
  between RDs of ``capped_row_keep`` are chosen in the tests, and each test
  gives its reasoning. ``capped_row_keep`` counts a PRE as forbidden only when
  the read of the open row was already capped at its ACT.
- ``pd_queued`` counts PWR.PD_IDLE from the last RD or WR of the rank rather
  than from the end of its burst, and excuses a read accepted up to 8 cycles
  before a PDE, an estimate from the 6-cycle bound of a row-hit read, because
  the specification gives no latency from AR to the queue.
- ``pwrgate_pd_bursts`` accepts requests to a rank after its PREA with power
  down enabled, because a power-down entry is now given up after its PREA
  when a request arrives, and from the ports such a PREA looks like one for a
  REF. Its count of entries given up is printed. The REF sequence is still
  checked for this rule by the other pwrgate tests.
- ``rmw_lost_merge`` and ``rmw_lost_random`` let a word merged in the 8
  cycles before the lost RMW read be either poisoned or filled exactly, since
  the write may merge before or after the read is picked.
- ``scrub_reread_ue`` does not check DROP_CNT, which the specification now
  leaves unchanged for a scrub word whose re-read is uncorrectable.
- ``reset_apb_short`` shows the payload hazard of the old front end only
  through ``a_payload_held``, because in a zero-delay run the clk side takes
  the new payload whole and every outcome it checks is allowed. Its aligned
  rounds need a ``presetn`` pulse shorter than a pclk period and a master that
  drives its setup on the falling pclk edge, as the bench does. At 100 MHz
  with a master on the rising edge the old design could not reach the window.
  The test has no random part, so its seed changes nothing.
- ``scrub_join_bad`` counts the rounds whose second scrub joined while the
  entry's read was in flight from the burst log, with an estimated scrub path
  of seven cycles. On the old pv_que it failed with 23 errors. Every round it
  counts is among the failures that the log prints, and so are the rounds of
  kinds 0 and 1 at a delay of 12 cycles, which it does not count, so the count
  is low. It has no random part either.

- ``bank_timer_min`` and ``bank_timer_cross`` require each gap to equal its
  minimum only for timing values of 8 device clocks or more (tRTP of 16 or
  more). Below that, commands to one bank are at least two cycles apart and
  a PRE came no earlier than the fourth cycle after the column command to
  its bank, so the scheduler sets the gap and only the device model's lower
  bound is checked. The specification states neither spacing.
- ``new_read_first_pick`` requires the ACT of a read to a closed bank within
  6 cycles of its AR handshake, the bound that ``interface.rst`` gives for
  the RD of a row hit, because the specification gives none for the ACT.
- ``make gls`` passes both checks on the netlist of pv_top of the RTL
  before the last changes of pv_bnk, pv_bst, pv_sch and pv_wdp (``make -C
  syn synth-top``, 1,028,661 cells) and on that of tree 1edf78d. It has not
  run on the netlist of the current RTL, because it cannot run beside a
  layout. The X check compile of pv_top peaked at 11.7 GB and the smoke
  verilation at 9.4 GB.
- The X check drives no AXI traffic. The smoke test runs our flop models in
  place of the library's UDP flops, and of the bound checkers only those of
  pv_bnk and pv_bst bind to pv_top's netlist.
- ``top_pwrgate_upd_stop`` first allowed pv_pwr a command only in the first
  cycle of an update stop. pv_pwr now decides a command two cycles before it
  issues, so a command decided in the cycle before the stop issues in the
  stop's second cycle, and seeds 1 and 3 failed on two PREAs and one REF
  issued there. The stop is internal, the specification only asks that the
  controller stop before it copies the timing registers, and the copy waits
  for ``pwr_quiet``, so the check now allows pv_pwr commands in the first two
  cycles and still none from pv_sch. This was a change of the check, not of
  the design.
- The first mapping of pv_top after the retiming showed a flop of pv_que
  (the age-cap flags of the write queue) without its reset. The flags are
  loaded in every cycle, so they hold a defined value from the first clock
  edge, and no test saw a difference. They now reset. A check that every new control flop has a reset was made on
  that netlist by comparing its unreset flops with those of the previous
  netlist, and found no other.
- ``make formal`` stays outside CI, and no harness covers pv_sch.
- ``act_window`` is proved for rank 0 only with the other ranks idle, and for
  tFAW and tRRD of at most 16 device clocks, where at most five ACTs share a
  window. It closes by k-induction (bitwuzla, depth 1) only with invariants
  that tie the window FIFO of pv_act and its registered fit codes to the
  harness history, and these are proved in the same assertion.
  ``pv_act_chk`` carries them as concurrent assertions (``a_win_*``) for every
  rank, with ``a_fit_window``, which compares every fit code with the
  checker's own window. They are checked only while every ACT of the rank
  since reset used one tFAW. They first ran on a scratch bench of pv_act alone
  outside the repository (random legal ACTs to every rank, tFAW from 1 to 255
  and two changes without reset, 14,670 ACTs, none fired). With the registered
  codes they ran in every test of the sch unit bench, whose logs match those
  of the combinational codes line for line, and in 13 top-level tests
  (latency, perf_seq, perf_act, act_once and cov_act_count with seed 1, and
  mix_util, inv_act_budget, pick_guard_write_mode and pick_wide_act_guard
  with seeds 1 and 2), whose figures are unchanged. None fired, nor in the
  whole ``make test`` and CI runs of the merged tree.
- The registered ``act_fit_now`` and the reordered ``act_fit_ahead`` were
  compared with the versions they replace on a scratch bench of the two
  pv_act copies side by side, outside the repository. It ran 8.3 million
  cycles with 4,563,849 random ACTs to every rank, each within the old codes,
  tFAW from 1 to 255 with changes while the window was not empty, and resets,
  and found no difference in any output. A bounded proof of the same pair in
  SymbiYosys did not get past depth 6 in about ten minutes and was stopped.
- ``bnk_state`` holds the scheduler to the bundle shape that ``pv_bnk_chk``
  asserts (``a_bundle_shape``). Without that contract its step failed at depth
  1, because the harness offered bundles that pv_bnk does not accept.
- ``pv_insert.m`` leaves out scrubs altogether, so
  the drop of a scrub word after an uncorrectable or lost re-read is modelled
  in ``pv_order.m`` only. Its weakened forms ``WEAK_SCRUB_DROP`` and
  ``WEAK_FILL_POISON_ANY`` still fail with that rule in place. The model checks
  data, not whether a scrub is written back, so a scrub word lost without a
  re-read is not an error there. Neither models the widening pair or the row
  of a latch. ``pv_insert.m`` models the out bits, the readiness compare and the
  rest rule, but not sectors, nor a write that waits a cycle while its entry
  is in the pick register. At two reads a run it never reaches a read that is
  turned away from a resting join target. That case is reached at three
  reads, which ran 2.8 million states with no error before the limit on
  processor time stopped it.

Coverage
--------

``make coverage JOBS=2`` passed on the current RTL in 1 hour 48 minutes of
wall time, with no compiler cache, on two cores that also ran testbench
builds and mappings (a load of 13 to 20). An earlier run with the cache warm
took about 22 minutes. Every unit test (102) and every top-level test of the
list (431) passed and left data.

=======  =======================  =======================
unit     lines                    branches
=======  =======================  =======================
pv_port  398 of 398 (100.0%)      208 of 208 (100.0%)
pv_msk   156 of 156 (100.0%)      44 of 44 (100.0%)
pv_que   348 of 348 (100.0%)      104 of 104 (100.0%)
pv_wdp   159 of 159 (100.0%)      54 of 54 (100.0%)
pv_rdp   275 of 275 (100.0%)      117 of 117 (100.0%)
pv_sch   718 of 718 (100.0%)      224 of 224 (100.0%)
pv_bnk   220 of 220 (100.0%)      31 of 31 (100.0%)
pv_act   170 of 170 (100.0%)      36 of 36 (100.0%)
pv_bst   192 of 192 (100.0%)      19 of 19 (100.0%)
pv_phy   218 of 218 (100.0%)      56 of 56 (100.0%)
pv_pwr   432 of 432 (100.0%)      200 of 200 (100.0%)
pv_reg   224 of 224 (100.0%)      91 of 91 (100.0%)
common   41 of 41 (100.0%)        27 of 27 (100.0%)
all      3,551 of 3,551 (100.0%)  1,211 of 1,211 (100.0%)
=======  =======================  =======================

The counts leave out the lines waived in ``dv/coverage_waivers.txt``, each
with its reason there: wiring-only files, the saturation of a 32-bit event
counter (more than 500 million cycles away) and the owed scrub-drop count of
``pv_que_wins.v`` saturating at seven, which cannot exceed one. Both line
waivers still name an uncovered line, which ``scripts/coverage.py`` checks.
Every line and branch of pv_sch is hit, the held-entry fit of the capped mark
included, so no test or waiver was added.

The run hit 361 of the 364 cover bins, and the other three are waived: the
two INCR crosses of more than 128 beats of 32 bytes, which cross 4 KB, and
``cg_pred`` train and decay in one cycle, which the history cannot produce
because a read either finds its line and trains or enters as a new line and
decays the oldest. The run counts 14,087 debt-forced and 1,501 gap-forced
REFs in ``cg_ref``, summed over the tests.

Weaknesses
----------

- The mutant runner's schema copies replace a row's expression also where
  its width is self-determined (inside a concatenation or replication), where
  ``?:`` takes the wider of its two arms. In every row of the table such an
  expression is a one-bit constant in both arms, so the widths match, but the
  runner does not check widths for new rows.
- CI on two cores takes longer than the requirements' aim of half an hour
  (README, CI time).
- A poisoned word that takes one more flipped data bit can decode as a
  corrected error and lose its poison. This is a limit of the (72,64) code,
  described in the specification.
- An ACT that is legal only in the last phase waits a cycle when the column command
  takes that phase, and so does an ACT whose window has room only from a
  later phase, because the window bit of the pick means room from phase 0.
- The latency bound of 4 x ``SCHED.AGE_CAP`` in ``interface.rst`` cannot hold
  when other ports keep many older misses to one rank queued with a slow
  window, because the read queue can then hold up to 64 older capped reads
  that drain at one tFAW per four 8-sector ACTs. The top-level tests of the
  bound keep the competing traffic to a fixed number in flight. The
  specification now states the bound with that condition, but gives no
  number of older reads at which it holds.
- When a widening PRE is picked with the ACT of its bank, the next ACT pick
  assumes the pair, with the ACT in the last phase and eight sectors, whether
  or not the bundle stage forms it. This can delay an ACT by a cycle and is
  not measured apart.
- A widening PRE and the ACT of its bank go out in one bundle only when the
  rank's window has room for eight sectors, because the widened cost is known
  too late to look up. Otherwise the PRE is dropped and issued later.
- The refresh sequencer issues one PREA per refresh, but a rank whose banks
  are closed while a bank timer still runs (``bnk_rank_closed`` waits for tRC)
  gets a PREA that closes nothing, one command cycle.
- The hold stage of pv_rdp relies on one column command a cycle, which lets
  at most w + 2 read bursts end in any w DFI cycles (``design.rst``, read
  return). ``a_bursts_per_cycle`` in pv_rdp and ``a_rd_backlog`` in pv_phy
  check it in every test. The bound was worked out by hand and repeated by
  the exhaustive search of ``scripts/burst_bound.py`` for windows of up to
  six cycles. No proof on the RTL was run.
- When tRTRS is below 2 or tCCD_S or tCCD_L below 3, three read bursts can end
  in one DFI cycle, and then only when the read latency is 2 or 3 above a
  multiple of four. pv_phy hands the third over a cycle late, so its last PHY
  beat to RVALID is 5 cycles, which the specification allows for the third
  burst of a cycle. ``top_ret_min_spacing_s1`` and ``_s2`` program all three
  timings to 1 at read latencies 22 and 23 and check the third burst at 5
  cycles whenever its port is free (README, Measured results).
- The predictor's history records the delivered mask at insertion as the
  fetched words, so a predicted word that the column command later drops
  still counts as fetched and is cleared by decay when unused.
- MRW and ZQC are issued only during init, so their race with traffic (a
  case of the rank claim) cannot be reached and has no test.
