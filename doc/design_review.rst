Design review
=============

The plan was reviewed independently before design work, from the
requirements and the plan alone. The review worked concrete cases through it
and reported only faults it could show. Every finding below was accepted
and the plan was changed. The last column names the test or run that covers
the case, and a row stays open until that test exists. A covering test that
fails is marked so in the row and is listed in ``known_issues.rst``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A read joins an entry that pv_sch picks in the same or the following
       cycle. The burst either leaves out the new words, which drops a demand
       word, or asks for sectors that are not open and gets poison.
     - high
     - An entry picked in the CAM cycle or held in the column pick register
       in the entry-write cycle is never joined, and a widened entry sits out
       the next pick.
     - ``pv_insert.m`` (weakened form of the join rule fails), ``unit_que_random_traffic``, ``top_model_join_picked_s1`` to ``_s6``, ``top_model_no_hold_s1`` to ``_s5``
   * - 2
     - Writes arrive fast enough to hold the write queue at the high
       watermark, so write mode never ends and an aged read waits forever. An
       aged write held behind an unissued read by the WAR rule cannot issue in
       write mode either.
     - high
     - Age-capped requests and reads that hold back an aged write are
       eligible in both modes.
     - ``unit_sch_age_capped_read_under_writes``
   * - 3
     - An RMW fill comes back after its entry was completed by a merge,
       drained and reallocated, and writes the old line's bytes into the new
       line. A merge and a fill on one word in one cycle lose the merge.
     - high
     - An entry with an RMW read outstanding is neither picked for its write
       nor freed until the fill returns. The merge wins and the fill enables
       are taken after it.
     - ``pv_order.m``, ``unit_que_rmw_fill_vs_merge``, ``unit_que_rmw_fill_vs_reuse``, ``top_model_free_on_rmw_s1``, ``top_model_fill_overwrite_s1`` to ``_s41``
   * - 4
     - A forwarding copy delayed by DRAM returns reads its write entry after
       a younger write merged into it, or after the entry was reused, and
       returns data that is too new or belongs to another line.
     - medium
     - The forwarded words are read out of pv_wdp in the insertion pipeline
       into a copy FIFO, and insertion stalls while it is full.
     - ``pv_order.m`` and ``pv_insert.m``, ``unit_que_copy_vs_merge_and_reuse``, ``top_model_wbuf_read_s1`` to ``_s13``
   * - 5
     - Reads of port 1 coalesce into slots of port 0 while port 1 holds
       RREADY low. The slots count only against port 0, so all 128 end up
       waiting on port 1.
     - medium
     - A shared slot counts against every port with an undelivered response
       in it, and a port coalesces only below its cap.
     - ``top_coal_stall_s1``, ``unit_rdp_slot_cap_stalled_ports``
   * - 6
     - Half-line reads keep 4-sector ACTs ready on one rank, and an 8-sector
       ACT never finds 8 free activations in the window, so its request
       starves.
     - high
     - When the oldest age-capped request's ACT is refused for budget, no
       other ACT goes to that rank until it fits.
     - ``unit_sch_wide_act_behind_narrow``
   * - 7
     - RDLAT is lowered by one cycle under traffic. Every later read takes the
       beats of the read before it, which are valid codewords, and returns
       wrong data with OKAY.
     - high
     - Timing and latency registers are shadowed and applied only once the
       data path has drained. A missing or unexpected beat fails every read
       in flight and pauses read issue until the return path is empty.
     - ``top_timing_update_s1`` and ``_s2``, ``top_timing_phy_offset_s1``, ``top_phy_delay_s1``
   * - 8
     - An RMW read loses its beat. The fill either never completes, so later
       reads of the word wait forever, or an idle all-zero beat, which is a
       valid codeword, fills the old bytes. A read forwarded from a poisoned
       write returns OKAY.
     - high
     - A failed RMW read stores its words poisoned and a failed scrub is
       dropped. pv_wdp keeps word poison bits that the copy carries, and the
       read buffer keeps word error bits.
     - ``unit_rdp_missing_beat_fails_reads``, ``top_phy_drop_s1``, ``top_poison_write_s1``, ``top_model_poison_newest_s1``
   * - 9
     - With only the rank fed back, pick N+1 must block the whole rank after
       an ACT. A rank then gets one ACT per 8 nCK, 1.06 to 1.5 times full-row
       mode, short of the 2x target.
     - high
     - The feedback carries rank, bank group, bank, entry, phase and ACT cost,
       and pick N+1 applies the exact tRRD and window rules without blocking
       a rank.
     - ``unit_sch_sector_act_rate``, ``top_perf_act_s1``
   * - 10
     - Four ports stream sequential lines and oldest-first picks two column
       commands to one bank group in consecutive cycles. tCCD_L fails one pick
       in five, about 80% of 25.6 GB/s against 90%.
     - high
     - Pick N+1 drops column candidates whose rank and bank group fail tCCD_L
       against the column command of cycle N.
     - ``unit_sch_seq_read_bandwidth``, ``top_perf_seq_s1``
   * - 11
     - At tFAW 34 nCK and tRC 74, 16 banks give at most 1.84 times the
       full-row activation rate, so a test timing set with a short tFAW cannot
       reach 2x whatever the scheduler does.
     - medium
     - The activation-rate target is measured at tFAW 48, tRRD_S 4,
       tRRD_L 8 and tRC 74, where full-row mode is window-limited.
     - ``top_perf_act_s1`` and ``unit_sch_sector_act_rate`` at the fixed timing set
   * - 12
     - Cycle 2 of the insertion pipeline chained the 4:1 QoS arbitration, the
       address mux, a 112-entry CAM and the hit reduction, about 20 gate
       levels or 3.4 ns against 2.5 ns.
     - high
     - Arbitration moves to cycle 1 on registered port valids, cycle 2 holds
       the predictor read and the CAMs, and the coverage check moves to
       cycle 3.
     - ``top_latency_s1`` (6 cycles) and ``make synth``, where pv_msk with
       the predictor read in cycle 2 has 441 ps of setup slack at the slow
       corner and pv_que, which holds cycle 3, has 269 ps
   * - 13
     - The pick loop resolved age cap, QoS class, hit and age after the
       feedback in about 16 gate levels, 2.8 ns.
     - medium
     - Age order and readiness are registered. The pick per previous bank
       group was withdrawn in the rework below. The loop starts from
       registers, and the column winner carries the code it leaves each
       column relation of the next pick.
     - ``make -C syn synth-top``, which maps pv_top whole with +363 ps at
       the slow corner, so the loop meets 2.5 ns inside pv_top. On its own
       under the interface split (``make -C syn unit-pv_sch``) the pick meets
       its share, and pv_sch misses by 68 ps on the new-entry path into its
       readiness, listed in ``known_issues.rst``.
   * - 14
     - A write buffer in flops is 27,648 bits with two 48:1 read muxes of 512
       bits, 50,000 to 80,000 cells in one unit.
     - medium
     - The data sits in eight 1R1W fakeregfile_64x64 lanes with bit write
       masks, and only byte valid and poison bits are flops.
     - ``make synth``, where pv_wdp maps to eight fakeregfile_64x64 macros
       and 52,117 cells with 704 ps of setup slack at the slow corner
   * - 15
     - With a cap of 64 of 128 slots per port, two stalled ports hold every
       slot and the reads of a third port wait on them.
     - medium
     - Each port is capped at 32 slots, and RMW and scrub reads take no slot.
     - ``unit_rdp_slot_cap_stalled_ports``, ``top_port_stall_s1``

Second review
-------------

A second pass over the plan and the requirements, by reading, found six more
cases. Each held for the plan and was settled as shown.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - An idle rank pulls in 8 refreshes and then turns busy. The credit lasts
       8 tREFI and 8 more refreshes are postponed, so the forced refresh comes
       at 16 tREFI, although no rule on the credit was broken.
     - high
     - A per-rank timer restarts at every REF and SRX and forces a refresh at
       8 x tREFI whatever the credit, so no gap exceeds 9 x tREFI. The device
       model checks the gap.
     - ``top_rev2_refgap_s1``, ``top_pwr_pd_refresh_s1`` and ``_s2``
   * - 2
     - In write mode, write bursts use the write buffer's only read port every
       cycle. A forwarded read that waits for it may copy after its write
       entry was drained and reused for another line, and returns that line's
       data with OKAY.
     - high
     - Write bursts win the port. A read whose copy had to wait repeats its
       CAM lookup and coverage check before copying.
     - ``top_rev2_forward_port_s1``, ``top_model_wbuf_read_s1`` to ``_s13``, ``unit_que_copy_vs_merge_and_reuse``
   * - 3
     - With no merge rule for the word poison bit, a clean partial write over
       a poisoned word can clear the poison of bytes it did not write, and a
       fill with an uncorrectable old word can poison a word that a newer
       write had already filled completely.
     - high
     - A clean write of all eight bytes clears poison and every other merge
       ORs it in. A fill poisons a word only when it supplies at least one of
       its bytes.
     - ``top_rev2_poison_merge_s1``, ``top_model_poison_newest_s1`` and ``_s2``, ``top_model_fill_poison_s1`` to ``_s31``
   * - 4
     - The predictor or a coalesced read widens a mask over a poisoned word
       that shares a beat with a good demanded word. The good read gets
       SLVERR, depending on predictor state and other ports' timing.
     - medium
     - Each response keeps its demand mask. SLVERR is given only for bad
       demanded words, and bad undemanded words are cleared from that
       response's RUSER.
     - ``top_rev2_undemanded_s1``
   * - 5
     - Three high-QoS ports keep reads waiting and always have one below its
       slot cap, so they win every freed queue entry. The low-QoS port's read
       is never inserted, and the scheduler's age cap cannot see it.
     - high
     - A read waiting at the port arbiter is aged, and once it reaches the age
       cap it wins the 4:1 arbitration whatever the QoS. Writes follow the
       same rule.
     - ``top_rev2_qos_starve_s1``
   * - 6
     - A newer write merges into a scrub entry and gets its B. A PHY read
       error then hits the scrub's fill, and dropping the scrub loses the
       acknowledged write or leaves one of its words partial.
     - high
     - On a PHY error a scrub entry is freed only when it has no valid bytes.
       Otherwise it is kept as a normal write and its still-partial words are
       stored poisoned.
     - ``top_rev2_scrub_phyerr_s1``

Review of the scheduler, bank-state and read-return rework
----------------------------------------------------------

A review of the reworked plan against the requirements (readiness from
per-entry bank status, bus rules carried in the pick feedback, the predictor,
the QoS class and the area budgets) found five cases. The pick per
previous bank group of item 13 of the plan review was withdrawn in this
rework, because at 112 candidates it multiplies the pick's area by sixteen.
Items are numbered on from the plan review.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - Pick N takes an entry's ACT, which issues in N+1. Readiness for pick
       N+2 is computed in N+1 from a status that lacks that ACT, so the entry
       is picked again and dropped, and a rank gets one ACT per 8 nCK instead
       of the 6 the activation target needs. Updating the status at the pick
       instead leaves a refused ACT's entry marked open.
     - high
     - Readiness computed in N+1 applies the bundle issued in N+1, and only
       issued commands update the entry status.
     - ``unit_sch_act_applied_once``, ``unit_sch_bank_status_races``,
       ``top_perf_act_s1``, ``top_act_once_s1``
   * - 17
     - A row-hit RD is picked for a rank, and in the next cycle pv_pwr reaches
       the postponement limit and puts PREA in phase 0 of the same bundle. The
       RD finds its bank closed and returns poison with SLVERR. SRE races the
       same way.
     - high
     - pv_pwr claims a rank at least the pick-to-issue depth before its first
       command, and pv_sch picks nothing for a claimed rank.
     - the claim assertions ``a_claim_held`` and ``a_claimed_rank_idle``
       in every top-level test, ``top_ref_force_hit_s1``,
       ``top_sr_under_hits_s1``, ``top_race_ref_dense_s1`` and ``_s2``,
       ``top_race_sr_queued_s1`` and ``_s2``
   * - 18
     - A read demands word 0 and the predicted word 3 is uncorrectable. The
       beat returns OKAY with word 3 in RUSER, and the master keeps corrupt
       data.
     - high
     - A bad word outside a response's demand is cleared from its delivered
       mask and raises no SLVERR.
     - ``top_pred_ue_s1``, ``top_coal_ue_partner_s1``
   * - 19
     - A read demands word 0 with word 1 predicted and hits a row open in
       sector 0 only. A second read demands word 1 and joins it. Word 1 is
       already in the combined mask, so nothing widens, and the RD moves only
       the open word 0. The second read never gets its demand word.
     - high
     - A join adds the new read's demand words to the entry's demand mask and
       its predicted words to the predicted mask, and predictions are no
       longer ORed into the demand mask.
     - ``unit_que_join_on_predicted`` (fails with the old join applied to a
       copy), ``top_coal_pred_join_s1``
   * - 20
     - A closed bank holds a latch for one row. A request to another row is
       not covered and sends a PRE that replaces the latch, the first request
       sends one back, and the two alternate, wasting PRE slots and delaying
       the ACT.
     - medium
     - A latch belongs to its row. A request to another row replaces it only
       when no queued request of the current mode is to the latched row, or
       at the age cap. A capped request does not replace a latch set for
       another capped request, nor close the row opened from it before a
       column command, except for the starvation guard. This holds also
       when the request reaches the cap after the row's PRE or ACT.
     - ``unit_sch_latch_keeps_row``, ``top_pre_trade_s1``,
       ``unit_sch_capped_rows_one_bank``, ``unit_sch_capped_after_open``,
       ``top_capped_row_keep`` (sets 1 to 4)

Review of the scheduler pick by queue
-------------------------------------

The pick was split by queue, so that the read queue and the write queue each
pick their own column command, ACT and PRE, and a two-way choice takes one
winner of each kind. The review of that split, with the starvation guard, the
age cap and the pick feedback, found five cases. Items are numbered on from
the rework review.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - 21
     - In read mode a capped read R to rank 0 is refused for window budget and
       becomes the guard, so the other ACTs of rank 0 are held. The write
       queue reaches the high watermark, and its capped write W, also to rank
       0, wins every two-way ACT choice in write mode and is refused every
       cycle. R fits later but never wins, and the controller can hang.
     - high
     - While a guard is held on a rank, every other ACT candidate of that
       rank is left out of the picks of both queues. The guarded request wins
       the ACT choice in either mode once its window bit sets.
     - ``top_pick_guard_write_mode_s1`` and ``_s2``,
       ``unit_sch_guard_either_mode``. Mutant row 74, the rank hold removed,
       survives ``top_pick_guard_write_mode_s1`` and fails the pick model of
       ``unit_sch_wide_act_behind_narrow``
   * - 22
     - Three ports stream writes faster than they drain, so write mode never
       ends and every winner of the write queue is capped. A capped row-hit
       read loses the two-way choice every cycle.
     - high
     - When the winners of both queues are capped, the queues take turns.
     - ``top_pick_capped_turns_s1`` and ``_s2``, ``unit_sch_capped_turns``
       (fails with mutant row 75, which ``top_pick_capped_turns_s1`` passes)
   * - 23
     - The guard shares the ACT pick. If the window bit of a capped wide ACT is
       part of the pick, the ACT is never picked, never refused and never
       guarded. If the pick skips the bit, the ACT wins and is refused every
       cycle, and the other ranks get no ACT.
     - high
     - A capped request that fails only its window bit is admitted while no
       guard is held, and becomes the guard when it wins. The guarded request
       stays out of the pick until its window bit sets, and the other ranks
       keep issuing.
     - ``top_pick_wide_act_guard_s1`` and ``_s2`` (fails with mutant row 76)
   * - 24
     - With the phase formed after the pick from the winner's bank, the loop
       holds an age pick, the queue choice, a 112-to-1 select and a 64-way
       lookup. If the phase is assumed instead, a rank-1 read after a phase-3
       rank-0 read is either dropped or blocked when it is legal.
     - high
     - Rules whose phase the feedback of the next pick needs exactly keep a
       2-bit phase per candidate, and the winner's phase comes from the same
       one-hot select as its bank. The other rules shrink to one legal bit.
     - ``unit_sch_rank_switch_phases`` (fails with mutant row 77),
       ``top_pick_rank_switch_phases_s1`` and ``_s2``
   * - 25
     - A read and an ACT C are both legal only at phase 3. Both win, the read
       takes phase 3 and C is dropped, but the next pick was fed C as issued,
       so C waits two more cycles.
     - medium
     - An ACT or PRE whose only legal phase is that of the column winner is
       neither picked nor fed back. The check is made ahead of the pick
       register.
     - ``unit_sch_act_behind_col_phase3`` (fails with mutant row 78),
       ``top_pick_act_behind_col_s1`` and ``_s2``, ``top_perf_act_s1`` (no
       ACT pick dropped). Row 78 passed ``top_perf_act_s1`` before that test
       had a limit on dropped ACT picks, and has not been run against the
       top-level tests since

Review of the queue view from flops
-----------------------------------

pv_top mapped whole missed 2.5 ns on a path from pv_que's insertion stage
through the queue view into the pick. The plan was changed so that the pick
reads only flops of pv_que, entries that stage 3 changes are removed by one
early bit per entry, and each interface's period is split between its two
units with a wire allowance. The revised plan was reviewed against the
requirements for faults that the change brings in.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - 26
     - A read joins entry E in cycle N and widens its demand from {0} to
       {0,6}. The early bit removes E from pick N only. In N+1 E's registered
       readiness still says hit from the old mask, E wins, and the RD reaches
       a bank whose sector 6 is closed. A merge that adds a word outside the
       open sectors loses that word the same way.
     - high
     - An entry is also out of the pick while its mask or kind differs from
       the values its registered readiness was computed from, a compare of
       flops.
     - ``unit_sch_join_widens_past_open``,
       ``unit_sch_merge_widens_past_open``, ``top_hold_join_widen_s1`` and
       ``_s2``, ``top_hold_merge_widen_s1`` and ``_s2``
   * - 27
     - On an idle controller R1 (line L, word 0) is accepted in cycle 0 and R2
       (line L, word 4) in cycle 1. R2 joins R1's new entry in cycle 4, the
       early bit and then the widened mask keep it out of picks 4 and 5, and
       R1 reaches the DFI in cycle 8 against the 6-cycle target.
     - medium
     - An entry that was out of the previous pick, a newly written one
       included, takes no join or merge. R2 takes its own entry, and the two
       reads reach the DFI in cycles 6 and 7.
     - ``top_latency_same_line_s1``, ``unit_que_join_after_out``
   * - 28
     - A port writes one word of line L every cycle, and each write merges
       into entry W. If only widening merges hold W out, a merge lands after
       the burst was chosen and is lost. If every merge holds W out, W never
       issues, a read of that word waits for ever, and a guard held by W stops
       every ACT of its rank.
     - high
     - Every join and merge holds the entry out of that cycle's pick, and the
       rule of item 27 keeps it free of merges in the next cycle, so a run
       holds one entry out of at most two picks in a row. The specification
       states the bound.
     - ``top_hold_write_stream_s1`` and ``_s2``, ``top_hold_poll_read_s1``
       and ``_s2``, ``unit_que_merge_every_cycle``,
       ``unit_que_merge_after_out``
   * - 29
     - The interface split lets the two shares fill the whole period, with
       nothing left for the wires between units, and pv_sch at about 300,000
       cells cannot be routed on a 24 GB machine near its budget.
     - medium
     - The shares of an interface add up to at most the period less 250 ps.
       Units above about 60,000 cells are routed at reduced queue and buffer
       depths from the same config and SDC, and placed at full size. The
       pv_sch budget stays 200,000 cells.
     - ``make -C syn synth-top`` (pv_top mapped whole under the split),
       ``make pnr``

Widening pairs and latch ownership
----------------------------------

pv_sch now takes an ACT's latch with its pick, and a widening PRE picked in
the same cycle for the ACT's closed bank and row forms a pair with it. Four
cases of that change are settled below. Items are numbered on from the review
of the queue view.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - 30
     - Rank 0's window holds 31 of 32 sectors and bank 5 is closed with {0}
       latched for row R. Reads of words 0 and 3 of R reach the pick
       together, so the 1-sector ACT and a PRE widening the latch to {0,3}
       are picked as a pair. Checked at the latch's cost, the pair opens two
       sectors and takes the window to 33.
     - high
     - The ACT of a pair is checked against the window at 8 sectors, and the
       window is charged the PRE's mask. A pair that does not fit sends the
       PRE alone and the ACT waits for the widened latch. When the ACT's
       request is age-capped, the ACT goes alone and the PRE is dropped.
     - ``top_latch_pair_fit_s1`` (31 sectors in the window) and ``_s2``
       (24, where the pair fits and leaves in one cycle), and
       ``unit_sch_pair_window_full`` and ``unit_sch_pair_capped_alone``
   * - 31
     - A column command to another bank takes the phase that the pair's PRE
       would use. If the PRE is placed after the ACT, the ACT opens the old
       latch and the PRE closes the row it has just opened, and pv_bnk and
       the candidates' status in pv_sch no longer match the device.
     - high
     - The PRE of a pair always reaches the DFI in an earlier phase of the
       same cycle than its ACT, and the bank state opens the PRE's mask.
     - ``top_latch_pair_phase_s1`` and ``unit_sch_pair_phase_order``, with
       a RD to another bank at each of
       phases 0 to 3 of the pair's cycle and the bank status compared after
       every ACT
   * - 32
     - Holding a pair's ACT until the window has room for 8 sectors can
       lower the activation rate of random single-sector reads below twice
       full-row mode, or drop ACT picks.
     - medium
     - Only a pair is checked at 8 sectors. The rate target and the limit of
       no dropped ACT pick stay as they are.
     - ``top_perf_act_s1``, which also prints the sectors activated per
       request and, with ``+SCH_PAIR_REPORT``, the pairs picked and those
       that did not fit
   * - 33
     - A closed bank holds {4..7} latched for the row of a queued write. In
       read mode a read of another row wants word 0, and a PRE that adds to
       the latch opens five sectors for one word. A read of another row for
       word 5, which the old latch covers, gets an ACT with the write's
       latch and opens four.
     - medium
     - A latch belongs to the row it was set for. A PRE that replaces another
       row's latch carries only the new row's words, an ACT applies a latch
       only for the row it was set for, and a request of another row that the
       old latch covers gets a replacing PRE.
     - ``top_latch_own_s1`` and ``unit_sch_latch_other_row``, with the read
       below the age cap, capped, and capped with the rank's window full. The
       capped cases run again with the write queue's high watermark at 1.
