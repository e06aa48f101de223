Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, probes or reasoning. Each line gives the
reason. ``make test`` runs every failing test listed here and reports it as
known, so it does not fail CI.

Failing tests
-------------

- ``top_port_rate_beat_s1``: one port streaming single-ID one-beat reads
  (ARLEN 0, ARSIZE 5) to sequential lines returns 0.50 R beats per cycle
  against the 0.9 of the targets table, because an AR is accepted only every
  other cycle. The same stream of two-beat full-line reads reaches 1.00
  (``top_port_rate_line_s1``).
- ``top_ref_force_hit_s1``: under continuous row hits to rank 0 at tREFI 160,
  every REF interval is 1.0 x tREFI, so refreshes are not postponed as
  "Refresh" requires for a rank with queued requests. The forced refresh
  itself is reached after idle periods and meets row hits without SLVERR or
  poison.

Surviving mutants
-----------------

Each of these rows of ``dv/mutants/mutants.tsv`` survived its test. Their CI
results are counted as known.

- ``mutant_2``: the read-entry reservation of pv_que also fires without a
  read in its entry-write stage. It survives ``unit_que_random_traffic`` and
  ``top_rq_fill_before_init_s1``, which queues reads from four ports before
  init and checks that all 64 read-queue entries fill. The reservation it
  adds is released in the next cycle, and no test has shown an entry lost to
  it.
- ``mutant_25``: the reset value of a per-ID flag in pv_port. It survives
  ``top_id_spread_s1``, which keeps more read IDs busy on every port than a
  port may have in flight from the first read after reset.
- ``mutant_40`` and ``mutant_41``: drawn for the predictor. Row 40 leaves the
  history full of stale lines while PRED_EN is clear, and row 41 resets the
  table to all ones. Both survive ``top_pred_rand_s1``, whose PRED_EN stays
  set from reset. Row 40 is expected to fail the predictor checker in
  ``top_pred_off_s1`` and row 41 to fail ``top_pred_reset_empty_s1``, but
  neither run had finished when this list was written, so both rows keep
  their drawn test and stay out of CI.
- ``mutant_42``: drawn for the predictor. The reset value of the delivered
  mask in the history's update stage, which is read only with its valid, so
  the row reads as equivalent. No proof was run.
- ``mutant_43``: drawn for the pick. Readiness assumes that an ACT with no
  latched mask opens no sector instead of eight. By reasoning this only costs
  cycles, because the bundle stage checks every command against the bank
  state, and no test measures the lost cycles.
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

Rows 7, 19 and 24 left the table because their lines are gone (the AR accept
logic of pv_port and the pick of pv_sch were rewritten, and the loop line of
row 24 occurs three times in pv_msk). Rows 31 and 35, deliberate bugs for the
pv_bst and pv_bnk checkers, left for the same reason and were planted again as
rows 37 and 38.

Missed targets
--------------

The clock target is 2.5 ns at the slow ASAP7 corner. ``make synth`` maps each
unit on its own with ``syn/unit.sdc``, which gives 30% of the period to the
logic outside the unit on every input and output. The design was synthesized
twice. The first run found pv_rdp at -514 ps and pv_bst at -412 ps, and both
were fixed for the second. In the second run these units miss the target:

- pv_bnk, -2,266 ps (TNS -3,078 ns, 177,775 cells). Every bank applies the
  commands of a bundle phase by phase, and each phase adds, compares and
  takes the maximum of the timers from the timing registers, so the four
  phases form one chain of about 108 cells from ``reg_cfg`` (tRP) to
  ``bnk_rank_closed`` and the ACT timers. The bank's timer updates must be
  computed for all phases in parallel, with the register sums formed a cycle
  ahead. The first run of pv_bnk was stopped before timing, so this is its
  only figure.
- pv_que, -52 ps (TNS -110 ns). The worst path runs from ``wdp_word_full``
  through the coverage check of the read in its entry-write stage to
  ``que_rq_pred``. That view output feeds readiness in pv_sch in the same
  cycle, so it is a real path at the top level too. The predicted words that a
  queued write covers in part are dropped in this stage, which added the depth.
- pv_sch has no figure. The first run was stopped by the memory limit of the
  machine during mapping, and the second run did not finish in the session.
  The unroll limit of the flow's slang front end was raised for it
  (``SYNTH_SLANG_ARGS`` in ``syn/config.mk``).
  The pick loop was rewritten so that every winner field is one AND-OR over the
  112 candidates, but it was not measured after that, and we estimate it at 20
  to 30 gate levels against a budget of about 9. The pick per previous bank
  group is not built.

pv_top as a whole has not been synthesized. The units add up to about 620,000
cells (four pv_port of 53,000 each), far more than the flow maps here in a
session, so the top-level slack and the paths between units are not measured.

Features not yet built
----------------------

- The coverage and formal targets that CI takes on once every unit runs at
  the top level, and ``make pnr``, which has not been run.

Weaknesses
----------

- A poisoned word that takes one more flipped data bit can decode as a
  corrected error and lose its poison. This is a limit of the (72,64) code,
  described in the specification.
- The bundle stage of pv_sch still drops a column command that fails the bus
  or spacing rules of the column command issued in the cycle before, because
  the pick applies only tCCD from it, not the turnarounds, rank switch or
  write-to-read. A temporary counter in the unit bench saw 5,080 of 19,852
  column picks dropped in ``unit_sch_timing_random`` (four ranks, mixed reads
  and writes) and none in ``unit_sch_sector_act_rate``. The throughput targets
  are met, but mixed traffic loses column slots.
- A widening PRE and the ACT of its bank go out in one bundle only when the
  rank's window has room for eight sectors, because the widened cost is known
  too late to look up. Otherwise the PRE is dropped and issued later.
- A read whose demand fits the latched mask widens it for its predicted words
  only while tRP still holds the ACT back. When tRP runs out on exactly the
  next cycle, the ACT can wait one cycle.
- The refresh sequencer issues one PREA per refresh, but a rank whose banks
  are closed while a bank timer still runs (``bnk_rank_closed`` waits for tRC)
  gets a PREA that closes nothing, one command cycle.
- ARREADY of a port depends on the same-cycle grant of the read arbiter in
  pv_msk, a path from the arbiter to the pin.
- A port picks the same read ID only every other cycle, so one master that
  streams one-line reads on a single ID and a single 256-bit R beat per line
  reaches 25% of 25.6 GB/s. With the full line demanded per one-beat AR the
  channel runs at 99.9% (``top_perf_one_port_s1``).
- The return queue of pv_rdp relies on one column command a cycle, which
  bounds the bursts waiting for the buffer write port at two. An assertion
  checks it.
- pv_rdp.v has about 850 lines, past the 600 at which a module is split.
- The predictor's history records the delivered mask at insertion as the
  fetched words, so a predicted word that the column command later drops
  still counts as fetched and is cleared by decay when unused.
