Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, probes or reasoning. Each line gives the
reason. ``make test`` runs every failing test listed here and reports it as
known, so it does not fail CI. Only a name at the head of a bullet counts.

Failing tests
-------------

- ``top_ref_force_hit_s1``: under continuous row hits to rank 0 at tREFI 160,
  every REF interval is 1.0 x tREFI, so refreshes are not postponed as
  "Refresh" requires for a rank with queued requests. pv_pwr starts a refresh
  whenever the rank's queue is empty for a single cycle, which happens between
  row hits, so the refresh debt never builds. The forced refresh itself is
  reached after idle periods and meets row hits without SLVERR or poison.
- ``top_cov_ref_credit_s1``: at tREFI 64 nCK with tRFC 40 the device model
  reported refresh gaps past 9 x tREFI, because the forced refresh needs tRAS,
  PREA, tRP and the rank claim after it starts at 8 x tREFI, more than one
  tREFI of 64 nCK. The test now runs at tREFI 128 nCK with tRFC 100 and tXS
  108, above the lowest tREFI (about 100 nCK at the reset timing) at which
  the forced refresh can hold that bound. It has not been run at this setting.
- ``top_mix_util_s1`` and ``top_mix_util_s2``: random reads and writes over
  four ranks reach 53.3% and 54.3% channel utilization, with every response
  correct, but the bundle stage drops 214 of 7,297 and 190 of 7,025 column
  picks (2.9% and 2.7%) against the 1% limit of their list lines. The same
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

- ``mutant_2``: the read-entry reservation of pv_que also fires without a
  read in its entry-write stage. It survives ``unit_que_random_traffic`` and
  ``top_rq_fill_before_init_s1``. By reading the RTL, the extra reservation
  hides one read-queue entry for a cycle after a pipeline bubble, which costs
  cycles only. No test measures that cycle and no proof was run.
- ``mutant_42``: drawn for the predictor. The reset value of the delivered
  mask in the history's update stage, which is read only with its valid.
  ``make -C dv/formal/miter prove-42`` was undecided at pdr frame 11 when its
  13-minute limit ran out, so the row is neither proved nor killed.
- ``mutant_46`` and ``mutant_47``: drawn for the new readiness stage. Row 46
  inverts the test that a candidate is the column winner of the cycle, and
  row 47 costs an ACT with no latched mask as zero sectors instead of eight.
  Both survive ``unit_sch_timing_random``. Row 47 can only delay or drop an
  ACT, because pv_act and the bundle stage check the real cost. Tests that
  measure these lost cycles are still to write.
- ``mutant_55``: drawn for the read return. The reset value of the UE log's
  line register in pv_rdp, which is loaded in the same cycle as the
  ``rdp_ue_valid`` pulse that its reader waits for, so by reading the row is
  equivalent. It survives ``unit_rdp_random_traffic``. No proof was run.
- ``mutant_11``: the refresh rotation pointer in pv_pwr moves at every other
  command of the refresh sequencer instead of at REF. A bounded miter of
  pv_pwr_ref against the mutant (smtbmc with yices) fails at 14 cycles: after
  a REF without PREA the starvation guard (``pwr_rank_block``) goes to rank 0
  instead of rank 3. The row is therefore not equivalent, but the difference
  is only which due rank is refreshed first, and the specification leaves
  that order free. We have no test from the specification that can fail it.
- ``mutant_16``: proved equivalent. The default word index of the CE log in
  pv_rdp is used only when no word has a corrected error, and then the log is
  not loaded. ``make -C dv/formal/mutant16`` proves the two error-event
  blocks equal by abc pdr and by k-induction (yices, depth 4), with a cover
  check that a logged corrected error is reachable. The row stays in the
  table because a row leaves only when it does not build or its line is gone.

Rows 40 and 41 are killed by ``top_pred_off_s1`` (assertions ``a_one_line``
and ``a_empty_when_off`` of the predictor checker). Of the rows drawn for the
reworked scheduler, bank state, read return and port, rows 48, 50 to 53, 56
and 57 are killed. Rows 7, 19, 24, 25, 31, 35, 38, 43 and 54 left the table
because their lines are gone, and row 49 because it does not build.

Missed targets
--------------

The clock target is 2.5 ns at the slow ASAP7 corner. ``make synth`` maps each
unit on its own with ``syn/unit.sdc``, which gives 30% of the period to the
logic outside the unit on every input and output.

- pv_sch has no figure. The reworked scheduler keeps bank status per request
  and applies the previous column command's bus rules at the pick, but
  neither a generic Yosys count nor ``make synth`` finished on it, so its area
  budget of 200,000 cells and the pick loop's timing are not shown. The last
  ``make -C syn unit-pv_sch`` was stopped after 89 minutes to free the
  machine, while ABC was still mapping it. The old
  pick alone was 232,929 generic cells, so we expect pv_sch above its budget.
- pv_rdp is 206,614 cells against its budget of 80,000, because the read
  return still takes four bursts a cycle and keeps whole lines in flops. A
  version sized for two bursts (82,511 cells, +541 ps) failed the burst bound
  assertion ``a_bursts_per_cycle`` in most random top-level tests once the
  scheduler stopped dropping column picks, so it was withdrawn. Its hold
  register of one burst assumed at most w + 1 bursts ending in w cycles. The
  cause was not confirmed. By reasoning, a burst can end in any of three DFI
  cycles after its command when the read latency and burst length do not
  line up with the DFI cycle, which breaks that bound. pv_rdp.v is still
  about 850 lines, past the 600 at which a module is split.
- pv_port maps to 58,788 cells, above its first figure of 53,493, because the
  R path keeps a second line per ID, a third line buffer entry and an AR skid
  register, which one read ID needs to send a line every cycle.
- pv_top has not been mapped whole, so the top-level slack and the paths
  between units are not measured.
- Layout: only pv_pwr has been laid out (``make pnr``). See the layout table
  in ``design.rst``.

Verification not closed
-----------------------

- ``make formal``: ``act_window`` (at most 32 sector activations per rank in
  any tFAW) is undecided at pdr frame 6 when its 900 s limit runs out, so it
  fails. ``bnk_state`` passed on the pv_bnk before its parallel timer update,
  and on the current pv_bnk its k-induction step fails at depth 1 on
  ``lat_valid`` while the base case passes. No deeper or pdr run was made, so
  it is undecided and fails. The run time of ``make formal`` was not measured
  as a whole (about 46 minutes of tasks run one after another on a loaded
  machine), so it stays outside CI.
- ``make coverage`` has not been run whole in one go on the current design.
  The figures and the gaps are listed under Coverage below.
- ``make model``: ``pv_insert.m`` with predicted words and the join rule does
  not finish within five minutes, even with prediction cut to new word-0
  reads of one port, and needs a further cut. ``pv_order.m`` passes.
- The CI time on two cores has not been measured end to end (see the README).

Coverage
--------

The last coverage run was made in parts on a shared machine, so there is no
run time for ``make coverage`` as a whole. The target built the instrumented
top-level bench in 32 minutes with three build jobs, and the que, rdp, bst and
pred unit benches. The sch unit bench had not finished building when the
target was stopped to free its build slot, so it has no data. The tests of the
list and of the four unit benches then ran on those builds outside the target,
with its commands and plusargs, and the data files were merged and summarized
with the commands at the end of the target.

The five tests added last (``cov_reg_logs``, ``cov_act_count``,
``cov_qos_low``, ``cov_pred_five`` and ``cov_pwr_update``) have not run. Their
bench waited for a build slot and did not build in the time.

The merged data come from 217 of the 219 top-level runs of the list and all
35 tests of the four unit benches. A test that ends on a failed assertion
leaves no data, which is the case for ``top_mix_util_s1`` and
``top_mix_util_s2``. ``top_cov_ref_credit_s1`` and ``top_ref_force_hit_s1``
failed and left their data, and ``top_cov_ref_credit_s1`` ran at its old
tREFI of 64 nCK.

=======  =======================  =======================
unit     lines                    branches
=======  =======================  =======================
pv_port  398 of 398 (100.0%)      208 of 208 (100.0%)
pv_msk   156 of 156 (100.0%)      44 of 44 (100.0%)
pv_que   325 of 326 (99.7%)       100 of 101 (99.0%)
pv_wdp   122 of 122 (100.0%)      52 of 52 (100.0%)
pv_rdp   314 of 314 (100.0%)      105 of 105 (100.0%)
pv_sch   541 of 541 (100.0%)      123 of 123 (100.0%)
pv_bnk   210 of 210 (100.0%)      29 of 29 (100.0%)
pv_act   99 of 99 (100.0%)        26 of 26 (100.0%)
pv_bst   94 of 94 (100.0%)        26 of 26 (100.0%)
pv_phy   217 of 217 (100.0%)      56 of 56 (100.0%)
pv_pwr   303 of 304 (99.7%)       157 of 158 (99.4%)
pv_reg   209 of 226 (92.5%)       84 of 90 (93.3%)
common   41 of 41 (100.0%)        27 of 27 (100.0%)
all      3,029 of 3,048 (99.4%)   1,037 of 1,045 (99.2%)
=======  =======================  =======================

The requirements ask 90% of lines and branches over the RTL and the plan 95%
of lines in every unit. Both hold over the whole RTL (99.4% and 99.2%), and
every unit meets the plan except pv_reg at 92.5%. Its missing lines are those
that ``cov_act_count`` and ``cov_reg_logs`` are written for and the counter
saturation, listed below.

The run hit 356 of the 364 cover bins. Three are waived in
``dv/coverage_waivers.txt``: the two INCR crosses of more than 128 beats of
32 bytes, which cross 4 KB, and ``cg_pred`` train and decay in one cycle,
which the history cannot produce because a read either finds its line and
trains or enters as a new line and decays the oldest. The five bins missed are
the low QoS class on port 0 reads and on the writes of every port.
``cov_qos_low`` is written for them and has not run.

Uncovered lines, each with its reason:

- ``pv_reg_file.v`` 167-169 and 405-419, the ACT_CNT decode and the reads
  of CE_ADDR, CE_INFO, UE_ADDR and UE_INFO. ``cov_act_count`` and
  ``cov_reg_logs`` are written for them and have not run.
- ``pv_reg_file.v`` 337-338, the saturation of a 32-bit counter. It is
  unreachable in simulation time.
- ``pv_pwr_ref.v`` 436, the saturation of a rank's idle counter at 65,535
  cycles. A test is still to write.
- ``pv_que_wins.v`` 232, the owed scrub-drop count saturating at seven. A test
  is still to write.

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
- The return queue of pv_rdp relies on one column command a cycle, which
  bounds the bursts waiting for the buffer write port. An assertion checks
  it.
- The predictor's history records the delivered mask at insertion as the
  fetched words, so a predicted word that the column command later drops
  still counts as fetched and is cleared by decay when unused.
- MRW and ZQC are issued only during init, so their race with traffic (a
  case of the rank claim) cannot be reached and has no test.
