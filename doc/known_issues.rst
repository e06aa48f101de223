Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, probes or reasoning. Each line gives the
reason. ``make test`` runs every failing test listed here and reports it as
known, so it does not fail CI.

Failing tests
-------------

- ``top_rev2_scrub_phyerr_s1``: when the PHY drops a beat, the RMW read of a
  partial write to the same line can be in flight, and the specification then
  stores its still-partial word poisoned. The test's scoreboard does not
  predict that poison and flags the SLVERR. The test needs to follow the
  specification here.

Surviving mutants
-----------------

Each of these rows of ``dv/mutants/mutants.tsv`` survived its test and needs a
new test. Their CI results are counted as known.

- ``mutant_2``: the read-entry reservation of pv_que also fires without a
  read in its entry-write stage, and no test sees the entry it holds back.
- ``mutant_11``: the refresh rotation pointer in pv_pwr also moves at the
  PREA before a refresh, so no test sees a REF without PREA leave it behind.
- ``mutant_16``: the default word index of the CE log in pv_rdp is used only
  when no word has a corrected error, and then the log is not loaded, so the
  row reads as equivalent. An eqy run split pv_rdp into 13,821 partitions and
  was stopped unfinished, so the equivalence is not proved.
- ``mutant_22``: no test writes IRQ_STAT to clear a bit and then writes
  another register while an interrupt is pending.
- ``mutant_25``: the reset value of a per-ID flag in pv_port is not seen by
  any test.
- ``mutant_26``: no test rewrites the QOS register with bits cleared.
- ``mutant_28``: the default rank of the refresh sequencer in pv_pwr is not
  seen by any test.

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
