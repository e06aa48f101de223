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
- ``top_cov_ref_credit_s1``: the device model reports a refresh gap past
  9 x tREFI on an idle rank at tREFI 64 nCK with tRFC 40, while another rank
  is busy. The test was written to reach the postponement limit of a busy
  rank, which the controller does not reach (see the test above), and its
  timing set is far below any real tREFI. Whether the gap is a controller
  fault at this extreme setting has not been worked out.
- ``top_mix_util_s1`` and ``top_mix_util_s2``: random reads and writes over
  four ranks reach 53.3% and 54.3% channel utilization, with every response
  correct, but the bundle stage drops 214 of 7,297 and 187 of 6,927 column
  picks (2.9% and 2.7%) against the 1% limit of their list lines. These
  counts were taken after the join and ACT fixes, on a bench build that also carried
  a temporary print of each dropped pick. In 208 and 183 of the drops the
  bank and bus codes allowed the command, and the picked command was an RMW
  read whose write entry no longer showed ``que_wq_rmw``. pv_que lowers
  ``que_wq_rmw`` once PV_FILL_DEPTH-1 RMW reads are in flight, so that the
  one more picked from the previous view can still issue, but the bundle
  stage rechecks ``que_wq_rmw`` and drops it. The unit bench drives no RMW
  reads, which is why ``unit_sch_timing_random`` drops nothing. A fix is to
  let the bundle stage issue a picked RMW read while its entry is valid, not
  ready and shows the same RMW mask. It was not made for want of time. The
  other 6 and 4 were issue gates (``rdp_skip_rd``) and pv_pwr command
  cycles. By reading, pv_sch_eff applies the same bus, turnaround, rank
  switch, tCCD and tWTR rules as pv_bst, and no drop had a failing bus code.
  The same runs drop 2 of 5,732 and none of 5,496 ACT picks. A join drop was
  fixed without a change in these counts. The bundle stage dropped a picked
  read whose entry pv_que held for a join tried in the same cycle, although
  pv_que then gives the joining read an entry of its own.
  ``unit_sch_timing_random`` now aims join tries at the picked read and
  issues 974 of them in the try cycle with no drop of 15,492 column picks. By
  reading, the old bundle stage would have dropped each of them, but the test
  was not run on the old RTL.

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
- ``mutant_47``: proved equivalent. The row costs an ACT with no latched mask
  as zero sectors instead of eight, but the cost is kept as sectors minus one
  in three bits, so both give seven. ``make -C dv/formal/miter prove-47``
  proves the whole of pv_sch_rdy equal to the mutant by abc pdr. The same
  miter finds row 46 not equivalent at step 1, which shows that it can fail.
  The row stays in the table and survives ``unit_sch_timing_random``.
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
reworked scheduler, bank state, read return and port, rows 46, 48, 50 to 53,
56 and 57 are killed. Row 46 is killed by ``unit_sch_seq_read_bandwidth``,
where sequential full-line reads reach half of the data bus. Rows 7, 19, 24,
25, 31, 35, 38, 43 and 54 left the table because their lines are gone, and
row 49 because it does not build.

Missed targets
--------------

The clock target is 2.5 ns at the slow ASAP7 corner. ``make synth`` maps each
unit on its own with ``syn/unit.sdc``, which gives 30% of the period to the
logic outside the unit on every input and output.

- pv_sch has no mapped figure. The reworked scheduler keeps bank status per
  request and applies the previous column command's bus rules at the pick.
  The last ``make -C syn unit-pv_sch`` was stopped after 89 minutes to free
  the machine, while ABC was still mapping it, so the pick loop's timing is
  not shown. The generic count of ``make -C syn generic-pv_sch`` (before the
  ACT placement and join fixes, which add a few compares and a two-bit
  register) is 487,745 cells against the area budget of 200,000, and the
  pick alone is 269,385. Read from the RTL, not measured, most of the pick
  is the four 112-wide priority picks, the per-candidate selects of bank,
  class and window codes, and the 112 x 112 priority matrix. We do not expect
  mapping to shrink that 2.4 times, so pv_sch misses its budget until the
  pick is split, for example by rank.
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
- ``make model``: ``pv_insert.m`` with predicted words and the join rule does
  not finish within five minutes, even with prediction cut to new word-0
  reads of one port, and needs a further cut. ``pv_order.m`` passes.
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
- The return queue of pv_rdp relies on one column command a cycle, which
  bounds the bursts waiting for the buffer write port. An assertion checks
  it.
- The predictor's history records the delivered mask at insertion as the
  fetched words, so a predicted word that the column command later drops
  still counts as fetched and is cleared by decay when unused.
- MRW and ZQC are issued only during init, so their race with traffic (a
  case of the rank claim) cannot be reached and has no test.
