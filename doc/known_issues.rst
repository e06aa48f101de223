Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, probes or reasoning. Each line gives the
reason. ``make test`` runs every failing test listed here and reports it as
known, so it does not fail CI.

Failing tests
-------------

None at present.

Surviving mutants
-----------------

Each of these rows of ``dv/mutants/mutants.tsv`` survived its test. Their CI
results are counted as known.

- ``mutant_2``: the read-entry reservation of pv_que also fires without a
  read in its entry-write stage. ``top_rq_fill_before_init_s1`` queues reads
  from four ports before init and checks that all 64 read-queue entries fill.
  It passes on the product. Its run against the mutant had not finished when
  this list was written, so the row still names its old test.
- ``mutant_25``: the reset value of a per-ID flag in pv_port. The new test
  ``top_id_spread_s1`` keeps more read IDs busy on every port than a port may
  have in flight, from the first read after reset, and passes on the product.
  Its run against the mutant had not finished.
- ``mutant_26``: the QOS register rewritten with bits cleared. The new test
  ``top_reg_rewrite_s1`` writes every RW register but CTRL with all ones and
  then with patterns that clear bits, QOS field by field, and passes on the
  product. Its run against the mutant had not finished.
- ``mutant_28``: the default rank of the refresh sequencer in pv_pwr, which is
  the rank the self-refresh exit starts from. The new test
  ``top_pwr_sr_exit_all_s1`` enters and leaves self-refresh on an idle
  controller three times and checks that every rank leaves it and serves a
  read. Neither its product run nor its mutant run had finished.
- ``mutant_11``: the refresh rotation pointer in pv_pwr moves at every other
  command of the refresh sequencer instead of at REF. A bounded miter of
  pv_pwr_ref against the mutant (smtbmc with yices) fails at 14 cycles: after
  a REF without PREA the starvation guard (``pwr_rank_block``) goes to rank 0
  instead of rank 3. The row is therefore not equivalent, but the difference
  is only which due rank is refreshed first, and the specification leaves
  that order free. ``top_pwr_ref_rotation_s1`` refreshes idle ranks without
  PREA beside busy ranks at a tREFI of 128 and the mutant still meets the
  9 x tREFI rule. We have no test from the specification that can fail it.
- ``mutant_16``: proved equivalent. The default word index of the CE log in
  pv_rdp is used only when no word has a corrected error, and then the log is
  not loaded. ``make -C dv/formal/mutant16`` cuts the error-event block out of
  pv_rdp, applies the row to a second copy and proves the two equal at their
  outputs with all inputs free, by abc pdr and by k-induction (yices, passes
  at depth 4), with a cover check that a logged corrected error is reachable.
  The extraction also checks that ``ce_word`` is read nowhere else in pv_rdp.
  The row stays in the table because a row leaves only when it does not build
  or its line is gone, and it survives every test.

Features not yet built
----------------------

- The sector predictor. pv_msk passes the demand mask through, and
  ``CTRL.PRED_EN`` and the ARUSER signature have no effect.
- QoS ordering inside pv_sch. QoS is applied at the 4:1 read and write
  arbiters only, with an age cap on each waiting request.
- Timing at 400 MHz has not been measured. ``make synth`` on the full design
  was tried twice: flat, ABC was still mapping when the one-hour limit stopped
  it, and with the units mapped one by one, ABC took about seven minutes for
  pv_act alone and the run did not finish in the time left. No slack figure
  exists yet.
- The coverage and formal targets that CI takes on once every unit runs at
  the top level, and ``make pnr``, which has not been run.

Weaknesses
----------

- A poisoned word that takes one more flipped data bit can decode as a
  corrected error and lose its poison. This is a limit of the (72,64) code,
  described in the specification.
- When two or three read bursts end in one DFI cycle, pv_phy hands the later
  ones to pv_rdp one or two cycles late, so RVALID can come five or six cycles
  after the last beat in that case. The idle target is met.
- A read whose coalescing target is picked in its entry-write cycle is turned
  back and replayed instead of taking an entry of its own, which costs a few
  cycles on that read.
- The pick loop of pv_sch is estimated at about 20 gate levels against a
  budget of 9, and the per-bank-group parallel pick is not built.
- A command that the bundle stage of pv_sch drops because it no longer fits
  wastes its slot. ACT and PRE to a bank wait one extra cycle after any
  command to that bank, and only one rank can be under the starvation guard at
  a time.
- ``bst_col_ahead`` of pv_bst predicts the earliest phase one cycle on
  rather than two, so the readiness stage sees some column commands later
  than they become legal. The bundle stage checks the exact rules, so nothing
  illegal is issued, but a column command can lose a cycle.
- A single-line read burst is accepted at one every two cycles a port, because
  ARREADY waits for the split register.
