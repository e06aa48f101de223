Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, probes or reasoning. Each line gives the
reason. ``make test`` runs every failing test listed here and reports it as
known, so it does not fail CI. Only a name at the head of a bullet counts.

Failing tests
-------------

- ``top_cov_ref_credit_s1``: the device model reports refresh gaps of 580 to
  604 nCK (9.06 to 9.44 x tREFI) on the busy rank at tREFI 64 nCK with tRFC
  40. The forced refresh starts at 8 x tREFI, as "Refresh" prescribes, and
  must then wait tRAS from the rank's last ACT, PREA, tRP and the rank claim,
  which takes longer than a tREFI of 64 nCK at the reset tRAS of 52 and tRP of
  22. The specification's "a whole tREFI left" does not hold below about
  100 nCK, so the test asks for a timing set outside what the rule can meet.
  The same run also reports idle rank 0 unrefreshed 145 cycles after its init
  ZQC, because pv_pwr counts the gap from the end of init rather than from
  each rank's ZQC, which matters only at such a short tREFI.
- ``top_mix_util_s1`` and ``top_mix_util_s2``: random reads and writes over
  four ranks reach 51.9% and 54.4% channel utilization, with every response
  correct, but the bundle stage drops 224 of 7,175 and 197 of 7,109 column
  picks (3.1% and 2.8%) against the 1% limit of their list lines. The same
  limit holds in ``unit_sch_timing_random``, where no column pick is dropped,
  so the rule that the pick misses at the top level is one the unit bench does
  not exercise. It has not been found.
- ``unit_sch_act_applied_once``: on random single-sector reads to new rows
  across 16 banks at the activation-rate timing set, 4 of 4,630 ACT picks are
  dropped by the bundle stage, against none required by the plan. The refused
  ACT half of the test passes. The activation-rate target is met
  (``top_perf_act_s1``, ``unit_sch_sector_act_rate`` with no dropped ACT).

Surviving mutants
-----------------

Each of these rows of ``dv/mutants/mutants.tsv`` survived its test. Rows that
survive do not run in CI.

- ``mutant_42``: proved equivalent. The reset value of the delivered mask in
  the predictor history's update stage is read only with its valid, which
  resets to zero. ``make -C dv/formal/miter induct-42 GUARD=hist_valid_s5``
  pairs every register of the two copies of pv_msk_hist, with the row's
  register paired only while ``hist_valid_s5`` is set, and proves the outputs
  and the pairs equal by k-induction (yices, depth 2). The earlier whole-module
  pdr run (``prove-42``) was undecided at frame 11.
- ``mutant_46`` and ``mutant_47``: drawn for the new readiness stage. Row 46
  inverts the test that a candidate is the column winner of the cycle, and
  row 47 costs an ACT with no latched mask as zero sectors instead of eight.
  Both survive ``unit_sch_timing_random``. Row 47 can only delay or drop an
  ACT, because pv_act and the bundle stage check the real cost. Tests that
  measure these lost cycles are still to write.
- ``mutant_55``: proved equivalent where the log is read. The reset value of
  the UE log's line register in pv_rdp shows on ``rdp_ue_line`` until the
  first uncorrectable error, but pv_reg_file loads the line and info only with
  ``rdp_ue_valid``. ``make -C dv/formal/mutant16 valid ROW=55`` compares the
  valids always and each line and info only with its valid, and proves them
  equal by abc pdr and by k-induction (yices, depth 4). The same miter
  comparing every output fails at once, as expected for this row.
- ``mutant_11``: the refresh rotation pointer in pv_pwr moves at every other
  command of the refresh sequencer instead of at REF. A bounded miter of
  pv_pwr_ref against the mutant (``make -C dv/formal/miter row-11``, smtbmc
  with yices) fails at 8 cycles: with every rank past the gap limit, after a
  REF to rank 1 the product refreshes rank 2 next and the mutant sends PREA to
  rank 0. The row is therefore not equivalent, but the difference is only
  which due rank is refreshed first, and the specification leaves that order
  free. We have no test from the specification that can fail it.
- ``mutant_16``: proved equivalent. The default word index of the CE log in
  pv_rdp is used only when no word has a corrected error, and then the log is
  not loaded. ``make -C dv/formal/mutant16`` proves the two error-event
  blocks equal by abc pdr and by k-induction (yices, depth 4), with a cover
  check that a logged corrected error is reachable. The row stays in the
  table because a row leaves only when it does not build or its line is gone.

Row 2 (the read-entry reservation of pv_que also made without a read in the
entry-write stage) is killed by ``unit_que_rq_last_entry``, which fills the
read queue with no column command and offers the last read after the
insertion stages have gone idle. The mutant turns that read back once while
an entry is free. Rows 40 and 41 are killed by ``top_pred_off_s1``
(assertions ``a_one_line`` and ``a_empty_when_off`` of the predictor
checker). Of the rows drawn for the
reworked scheduler, bank state, read return and port, rows 48, 50 to 53, 56
and 57 are killed. Rows 7, 19, 24, 25, 31, 35, 38, 43 and 54 left the table
because their lines are gone, and row 49 because it does not build. Rows 58
to 65 were drawn for the two-burst read return and its hold stage of two. All
eight are killed by ``unit_rdp_random_traffic``. Row 61, the take of the
first hold entry, runs in CI, and the others run in ``make mutants`` only,
because each costs a unit bench build that the two-core CI time has no room
for.

Missed targets
--------------

The clock target is 2.5 ns at the slow ASAP7 corner. ``make synth`` maps each
unit on its own with ``syn/unit.sdc``, which gives 30% of the period to the
logic outside the unit on every input and output.

- pv_sch has no mapped figure, so its timing at SS and FF is not known.
  Before mapping it is 487,745 generic cells (``make -C syn
  generic-pv_sch``) against its budget of 200,000 mapped cells, and
  pv_sch_pick alone is 269,385 (see the Synthesis section of ``design.rst``).
  The flat ``make -C syn unit-pv_sch`` was stopped after 89 minutes in ABC.
  The second attempt keeps the submodules of pv_sch as hierarchy. ABC mapped
  pv_sch itself, pv_sch_age, both pv_sch_eff and pv_sch_out in about five
  minutes, then ran for 61 minutes on pv_sch_pick alone, and the run was
  stopped there after 81 minutes in all, to end within the time available.
  pv_sch_rdy and pv_sch_st were not reached. Memory was not the limit (Yosys
  held about 1.5 GB and ABC 0.3 GB).
- pv_rdp maps to 88,500 cells (``make -C syn unit-pv_rdp``, +577 ps at SS)
  against its budget of 80,000. The read return takes two bursts a cycle and
  keeps line data in flops only in the decoded window, the write stage, the
  two hold entries and the copy FIFO. The version with one hold entry
  (82,511 cells) failed ``a_bursts_per_cycle`` in ``top_mix_util_s1`` once
  more than w + 1 bursts ended in w cycles, which one column command a cycle
  allows, so the second entry stays and the area target is missed.
- pv_port maps to 58,788 cells, above its first figure of 53,493, because the
  R path keeps a second line per ID, a third line buffer entry and an AR skid
  register, which one read ID needs to send a line every cycle.
- pv_top has not been mapped whole, so the top-level slack and the paths
  between units are not measured. ``make synth-top`` was not run, because it
  maps pv_sch_pick with the same ABC script, which did not finish on that
  module alone.
- Layout: only pv_pwr has been laid out (``make pnr``). See the layout table
  in ``design.rst``.

Verification not closed
-----------------------

- ``make formal`` passes all ten tasks, but stays outside CI. With two jobs
  (``make -C dv/formal JOBS=2``) it took 282 s on the shared machine, and the
  tasks took 499 s added up. The longest are ``bnk_state`` (126 s),
  ``secded`` (106 s) and ``act_window`` (93 s).
- ``act_window`` is proved for rank 0 only with the other ranks idle, and for
  tFAW and tRRD of at most 16 device clocks, where at most five ACTs share a
  window. It closes by k-induction (bitwuzla, depth 1) only with invariants
  that tie the window FIFO of pv_act to the harness history, and these are
  proved in the same assertion. ``pv_act_chk`` carries them as concurrent
  assertions (``a_win_*``) for every rank, checked only while every ACT of the
  rank since reset used one tFAW. They were run only on a scratch bench of
  pv_act alone outside the repository (random legal ACTs to every rank, tFAW
  from 1 to 255 and two changes without reset, 14,670 ACTs, none fired). The
  sch unit bench and the top-level bench were not rebuilt with them.
- ``bnk_state`` holds the scheduler to the bundle shape that ``pv_bnk_chk``
  asserts (``a_bundle_shape``). Without that contract its step failed at depth
  1, because the harness offered bundles that pv_bnk does not accept.
- ``make coverage`` was run on part of the suite only (63 top-level tests and
  the que and rdp benches, before the last merges): 99.0% of lines and 98.5%
  of branches over that set, pv_reg at 92.5% of lines, below the plan's 95%,
  because the log register reads and the ACT_CNT decode were not hit. Bins
  missed there: predictor train and decay in one cycle, five predicted words,
  and the low QoS class on port 0 reads and every port's writes (a test must
  set ``QOS.CLASS_THR`` above the ports' QoS). Uncovered lines: the
  self-refresh request dropped during entry in ``pv_pwr_ref.v`` (unreachable
  under the four-phase handshake), the ``issue_ok`` arms of PDE, SRE, PDX and
  SRX under ``CTRL.UPDATE``, the saturation of the idle counter and the
  owed-drop count (tests to write), the cycles-since-refresh saturation and
  the 32-bit counter saturation in pv_reg_file (unreachable in simulation
  time), and ``split_err_q`` in pv_port (not checked).
- ``make model``: ``pv_insert.m`` passes (264,552 states in 213 s with
  ``make -C model pv_insert``), with prediction only on new word-0 reads of
  port 0 (see "Ordering models" in ``design.rst``). ``pv_order.m`` passed in
  274 s earlier, but in the last run on a loaded machine it did not finish
  within the five-minute limit, so ``make model`` failed there.
- The CI time on two cores has not been measured end to end (see the README).

Weaknesses
----------

- A poisoned word that takes one more flipped data bit can decode as a
  corrected error and lose its poison. This is a limit of the (72,64) code,
  described in the specification.
- pv_sch looks up the bank state for one new entry per queue in a cycle, so a
  second read entry shown in the same cycle is ready a cycle later. An ACT
  that is legal only in the last phase waits a cycle when the column command
  takes that phase. The depth of the new-entry lookup path and of the pick
  loop is estimated at 24 gate levels or more and not measured.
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
  in one DFI cycle. pv_phy hands the third over a cycle late, so its last PHY
  beat to RVALID is 5 cycles against the target of 4. The data is correct by
  reading the RTL, but no test programs such timing, so neither the latency
  nor the late hand-over has been run.
- The predictor's history records the delivered mask at insertion as the
  fetched words, so a predicted word that the column command later drops
  still counts as fetched and is cleared by decay when unused.
- MRW and ZQC are issued only during init, so their race with traffic (a
  case of the rank claim) cannot be reached and has no test.
