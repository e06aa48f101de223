Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review, probes or reasoning. Each line gives the
reason. ``make test`` runs every failing test listed here and reports it as
known, so it does not fail CI.

Failing tests
-------------

- ``top_ecc_ce_s1``: corrected errors are corrected, counted and logged, but
  no scrub is written back, because scrub is not built yet.
- ``top_rev2_scrub_phyerr_s1``: the case needs a scrub entry that a PHY error
  meets during its fill, and scrub is not built yet.
- ``top_model_scrub_drop_s2``: the PHY error is meant to meet the scrub's
  re-read, and scrub is not built yet. Its data checks pass.
- ``unit_que_scrub_vs_newer_write``: pv_que takes no scrub request, because
  scrub is not built yet.
- ``unit_rdp_decode_corrected``, ``unit_rdp_cpl_latency``,
  ``unit_rdp_missing_beat_fails_reads`` and ``unit_rdp_random_traffic``: each
  also expects a scrub request after a corrected error, and pv_rdp raises none
  yet. Their other checks pass.

Features not yet built
----------------------

- Scrub of corrected words. pv_rdp never raises ``rdp_scrub_valid`` and pv_que
  takes no scrub, so DROP_CNT never counts. ``CTRL.SCRUB_EN`` has no effect.
- The sector predictor. pv_msk passes the demand mask through, and
  ``CTRL.PRED_EN`` and the ARUSER signature have no effect.
- QoS ordering inside pv_sch. QoS is applied at the 4:1 read and write
  arbiters only, with an age cap on each waiting request.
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
- A single-line read burst is accepted at one every two cycles a port, because
  ARREADY waits for the split register.
