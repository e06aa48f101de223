Pipersville-DMC microarchitecture
=================================

The controller carries line requests from four AXI4 ports to one 72-bit
channel of sectored DRAM. Each request keeps its 8-bit word mask from the port
to the pins, and the mask decides which sectors are opened and how many beats
the burst moves. Insertion into the queues of pv_que is the single point of
order, and everything behind it is free to reorder by bank state. The external
behaviour is specified in ``interface.rst``, and this note covers how the
units produce it.

Units and data flow
-------------------

::

    AXI x4 <--> pv_port x4 --- read lines ---> pv_msk --+
                 |     |                                 v
                 |     +------- write lines --------> pv_que ------> pv_sch ------> pv_phy <--> DFI
                 |                                 RQ 64, WQ 48      |   ^          ^   |
                 |                                       |           v   |          |   |
                 |                                       |     pv_bnk pv_act        |   |
                 |                                       |     pv_bst pv_pwr        |   |
                 |                                       v                          |   |
                 |                                    pv_wdp ----- write beats -----+   |
                 |                                   48 lines                           |
                 |                                 copy |  ^ fill                       |
                 |                                      v  |                            |
                 +<--------------- R beats ---------- pv_rdp <------- read bursts ------+
                                                  128 lines, ECC

    APB <--> pv_reg --> configuration of every unit

========  ==============================================================================
unit      job
========  ==============================================================================
pv_port   AXI4 slave per port. Splits INCR and WRAP bursts into line requests, derives
          the masks, stages one write line, returns B in AW order, and keeps the
          response table of 64 tags linked per ID that orders R lines.
pv_msk    4:1 read arbitration by QoS with an age cap, predictor lookup and training,
          coalescing against unissued reads, and the hold of reads that touch a
          partly written word.
pv_que    read queue of 64 and write queue of 48 entries with line CAMs, 4:1 write
          arbitration, merging, forwarding, the WAR hold, RMW and scrub entries, ages.
pv_sch    sector-aware first-ready, first-come pick over 64 banks with read and write
          modes, watermarks, age cap and QoS. Issues up to one column command, one ACT
          and one PRE a cycle.
pv_bnk    per-bank open row, open sectors and latched mask, and the intra-bank timers.
pv_act    per-rank window of sector activations and ACT spacing by bank group.
pv_bst    data-bus occupancy by beat, column spacing and turnarounds.
pv_wdp    write buffer with byte valid and word poison bits, merge, RMW fill, copy-out
          for forwarding, SECDED encode at drain.
pv_rdp    SECDED decode per beat, line assembly by mask, the 128-line read buffer, its
          slots and references, the copy FIFO, fill and scrub requests, error events.
pv_pwr    init, per-rank refresh with postponement and pull-in, power-down,
          self-refresh. Takes the row slots when it issues.
pv_phy    packs commands into DFI phases, places write beats at WRLAT, enables and
          checks read beats at RDLAT, drives CKE, CS and the DRAM reset.
pv_reg    APB4 front end on pclk, register file on clk, shadowed timing registers,
          counters, logs and interrupt.
========  ==============================================================================

We keep the per-port response table in pv_port rather than in pv_rdp. Each
entry holds the beat information of its line (first beat, beat count, byte
lanes, demand mask, last line of the burst), and only the port has that.
pv_rdp owns the slots, their references and the buffer, and tells the ports
when a slot is done.

Insertion pipeline
~~~~~~~~~~~~~~~~~~

The clock is 2.5 ns, and at the slow ASAP7 corner a 32-bit add takes 1.1 ns.
No stage holds more than a CAM compare and a priority pick, or a 64-way mux and
a compare. An idle row-hit read runs as follows, from the AR handshake in
cycle 0.

=====  ============================================================================
cycle  stage
=====  ============================================================================
1      pv_port decode, mask and line split. pv_msk picks one of the four ports
       from registered port valids, QoS and age.
2      predictor read, read-queue and write-queue CAM
3      forwarding coverage check, pv_que entry write, bank state lookup and
       readiness of the new entry
4      pv_sch pick
5      pv_bst phase, pv_phy command register
6      command on the DFI
=====  ============================================================================

This meets the target of 6 cycles with no slack, so no unit may add a stage
on this path. ARREADY is a flop. An AR that arrives while the split register
of pv_port is busy waits in a skid register, and ARREADY is low while it does.
The skid register is bypassed when empty, so an AR reaches the split register
in the cycle after its handshake, and a port accepts a single-line burst every
cycle for as long as pv_msk grants it every cycle.

The queue view shows a new read entry only from the cycle after it is written.
pv_sch takes the entry from the new-entry port of pv_que in cycle 3 instead,
so that its readiness is computed in that cycle and the entry is in the pick
of cycle 4. Of two reads of one line accepted one cycle apart on two ports, the
second does not join the first (see "Queue view"). It takes an entry of its
own, and its RD waits a cycle while the first read's RD holds the bank in the
pick register, so the two reach the DFI 6 and 7 cycles after their ARs
(``top_latency_same_line_s1``).

Write lines skip pv_msk. They go from the ports to the 4:1 write arbiter and
the write-queue CAM in pv_que, and a burst's B waits until every one of its
lines is merged or allocated.

Sector predictor
~~~~~~~~~~~~~~~~

The predictor sits in pv_msk as pv_msk_pred, with its training history in
pv_msk_hist. Its table of 512 masks is held in flops. pv_msk folds the
signature of each arbitration candidate into the 9-bit index in cycle 1, so
cycle 2 holds only the 512:1 read of 8 bits beside the queue CAMs. The entry's
words outside the demand mask go to pv_que as msk_ins_pred. A replayed read
looks the table up again.

Training needs the delivered mask, and that is decided in the entry-write
stage of pv_que, after it has dropped predicted words that a queued write
covers in part. pv_que therefore reports every insertion back to pv_msk
(que_rins_valid and que_rins_mask), and training runs in two stages behind the
entry write, off the read's path:

=====  ============================================================================
cycle  stage
=====  ============================================================================
3      pv_msk registers the report with the read's line, index and demand mask
4      line CAM over the 16 history lines, with the bypass from cycle 5
5      history line read, one table write and the history update
=====  ============================================================================

In cycle 5 a read found in the history is a follow-up. Its demand words that
the line had not fetched are ORed into the entry of the line's index, and the
line adds the read's delivered words to its fetched words and its demand words
to its used words. A read that is not found enters at the tail. Once the
history is full the tail holds the oldest line, which leaves in the same
cycle, and its fetched words that were never used are cleared from the entry
of its index. A read thus either trains or decays, never both, but the table
still gives a training OR precedence over a decay clear on one word. The write
lands at the end of cycle 5, so a lookup in cycle 5 reads the old entry.

The CAM in cycle 4 sees the history before the update of the read in cycle 5,
and two cases are settled there:

- When the read in cycle 5 has the same line, the read in cycle 4 is a
  follow-up at the position that read writes, its own hit position or the tail.
- When the read in cycle 5 enters, a match on the tail line is ignored,
  because that line is leaving.

Cycle 5 reads the history line from the flops, which already hold the update
of the previous cycle, so it needs no bypass of its own.

While ``CTRL.PRED_EN`` is clear, lookups return zero, no report is registered
and the table and history are cleared every cycle. A read trains only when
PRED_EN is set in cycles 3, 4 and 5. The longest training stage is cycle 4, a
16-entry 29-bit CAM with one more line compare, and cycle 5 holds a 16:1 mux,
the training mask and the 9-bit decode of the table write.

Return pipeline
~~~~~~~~~~~~~~~

When the last beat of a read is on ``dfi_rddata`` in cycle T:

=====  ============================================================================
cycle  stage
=====  ============================================================================
T+1    pv_phy capture register, holding the lanes of cycle T and every burst that
       ended in it, each with the lane of its first beat
T+2    SECDED decode of the eight lanes, registered next to the decoded lanes of
       cycle T-1
T+3    word assembly of each burst, read buffer write, and a bypass of the whole
       line into the port's R register
T+4    RVALID
=====  ============================================================================

This meets the target of 4 cycles for every burst, also when two end in one
DFI cycle. A third burst ending in the same cycle, which needs tRTRS below 2 or
tCCD below 3, takes 5 cycles (see ``known_issues.rst``). The bypass is taken
when the completing slot holds the line the port sends next. Otherwise the
port reads the slot back later through its own read request.

Bursts reach pv_rdp in the cycle after their last beat, and we size the
return path by how many can end close together. Beat positions are counted
in lanes, eight to a DFI cycle. A RD at time ``T`` starts at lane
``2(T + RDLAT)``, which is always even, and a burst of ``n`` beats ends ``n - 1``
lanes later. Bursts never overlap, so a burst starts at least one lane after
the previous one ends. At most one column command is issued a cycle, so ``m``
consecutive RDs span at least ``4(m - 1) - 3`` nCK, from phase 3 of one cycle
to phase 0 of the cycle ``m - 1`` later. tCCD and tRTRS only lengthen the
gaps, and the specification sets no lower limit on them. The bound follows:

- Take the first burst that ends in a window of ``w`` DFI cycles. Every later
  burst that ends in the window also starts in it, at lane 2 of the window or
  later. The ``m`` of them span at least ``8(m - 1) - 6`` lanes of starts,
  which must fit before lane ``8w``, so ``m <= w + 1``. At most ``w + 2``
  bursts therefore end in any ``w`` DFI cycles. ``scripts/burst_bound.py``
  reaches the same counts by exhaustive search over RD placements for windows
  of up to six cycles, at tCCD 1 and tRTRS 0 and at the reset values. It is
  run by hand and is not part of CI.
- Three bursts end in one cycle only when two RDs are 2 nCK or less apart,
  which needs tRTRS below 2 (one-beat bursts of different ranks) or tCCD_S or
  tCCD_L below 3. With the reset values (tRTRS 2, tCCD_S 4) at most two end
  in a cycle, and two cycles can end two each, for example one-beat bursts of
  alternating ranks 3 nCK apart.

The return path is sized for exactly that:

- pv_phy keeps the descriptors of the bursts in flight in two FIFOs filled in
  turn, so the two oldest bursts sit at the FIFO heads. A burst is handed over
  in the cycle after its last beat, and the beats stay in their lanes. When
  three end in one cycle the third is handed over one cycle later, as the first
  burst of that cycle, which still leaves at most ``w + 2`` in ``w`` cycles.
  After a PHY read error the remaining bursts are flushed one a cycle.
- pv_rdp decodes each captured DFI cycle once, with eight decoders, and keeps
  the previous cycle. A burst spans at most two cycles, so the first burst of a
  cycle picks its words from these sixteen lanes by its start lane and mask.
  The second starts after the first one's last beat and needs only the eight
  lanes of the current cycle.
- The read buffer has one write port per word lane, and bursts that end
  together can share a lane. The buffer write, the slot state, the ECC events,
  the fill and the scrub request therefore take one burst a cycle, oldest
  first, and the bursts behind it wait in a hold stage of two entries. With
  one burst served a cycle and at most ``w + 2`` arriving in ``w`` cycles, no
  more than two ever wait, and nothing on the return path stalls.
  ``a_bursts_per_cycle`` in ``pv_rdp_chk`` fails if a third would have to wait,
  and ``a_rd_backlog`` in ``pv_phy_chk`` checks the same bound at the pv_phy
  output. Both are bound in every top-level test.
- A burst that carries every word of its slot goes to the ports in T+3 on one
  of two completion channels, with the line of the register it sits in. The
  write channel carries the burst that takes the write port straight from
  pv_phy, with the write-stage register as its line, or a burst that enters
  hold entry 1, with that entry. The hold channel carries the burst that
  enters hold entry 0. A burst enters entry 1 only while the write port serves
  the hold stage, so the two uses of the write channel never meet. Line data
  is therefore held in flops only in the decoded window, the write stage, the
  two hold entries and the copy FIFO.

A slot whose burst still waits in the hold stage is not handed out again.
The port keeps a bypassed line's release until the slot is done, which keeps
the rule that a slot is released only once its buffer write is complete.

Each port's references to slots are kept in a table of 32 entries, one per
slot the port holds, with the number of the port's responses that wait on it.
The port's slot cap guarantees a free entry for every insertion. A per-slot
bit for each port marks the slots in use, and the lowest free slot is picked
from them by a binary tree.

Command issue
-------------

Every timer in pv_bnk, pv_act, pv_bst and pv_pwr counts nCK from the start of
the current controller cycle. A command is legal at phase p when its timer is
at most p. A command issued at phase p loads its timer with t + p, and every
cycle subtracts 4.

In one cycle pv_sch may issue one column command, one ACT and one PRE, in
three different phases and to three different banks, except that a widening
PRE may go to the bank of the ACT in an earlier phase (see the bundle stage
below). pv_bst places the column command first, then the ACT and the PRE take
the earliest free legal phases.
When pv_pwr issues, its command owns the cycle alone on phase 0.

Feedback loop
~~~~~~~~~~~~~

The scheduler has three stages. In cycle N the readiness stage classifies
every candidate from its bank status and registers the result. In cycle N+1
the pick stage chooses one column command, one ACT and one PRE from those
flops, and in cycle N+2 the bundle stage places them in phases and issues
them. Readiness and the pick each apply the bundle issued in their own cycle.
For the pick that bundle is the content of the pick register, which makes the
pick register the one single-cycle loop of the command path.

Each of the 112 candidates keeps the status of its bank in flops in pv_sch_st:
bank open, open in the candidate's row, the open sectors, latch valid, the
latched mask and whether the latch was set for the candidate's row.
The status is written by one lookup of pv_bnk's state when the entry is new,
with the commands of that cycle applied, and is then kept up to date by
comparing every issued ACT, PRE, PREA, REF and SRE against the candidate's
bank and row. Only issued commands are applied, so a refused or dropped ACT
leaves its request closed.
The masks are kept rather than hit bits, so a join, a merge or the change from
RMW read to write needs no new lookup.

The capped mark of a bank says that its open or latched row belongs to an
age-capped request and that no column command has gone to the bank since the
row's PRE, or since its ACT with no mask latched. pv_bnk does not keep it, so
pv_sch_st keeps one bit per bank, and the lookup and every entry read the bit
of their bank. The mark is set in these cases:

- a PRE whose request is capped,
- an ACT with no mask latched whose request is capped,
- a PRE to the row the bank already holds, open or latched, while the mark is
  set, because its mask carries that row's words as well,
- a queued capped request of the current mode fits the row, that is, it hits
  the open sectors or is to the latched row within the latched mask, and no
  column command has gone to the bank since the row's PRE or unlatched ACT.

A column command to the bank clears it, and a PRE or an ACT with no mask
latched writes it anew. A REF, PREA or SRE leaves it as it was, so it is read
only while the bank is open or latched. A plain request's widening PRE, alone
or in a pair, or its sector-miss PRE of the open row, therefore leaves the row
marked for the capped request, and a request that reaches the cap after its
row's PRE or ACT marks the row as well.

The last case is an OR per bank over the 112 candidates, which shares the
bank decode of the bank guard in pv_sch_rdy. It is formed from the queue view
and each entry's status before the bundle, with no term of the bundle, so the
mark that a request's cap sets is in the status that the readiness of the same
cycle reads. A PRE or an unlatched ACT of the bundle can make a row fit a
capped request that the OR has not seen yet. Such a bank is therefore not
precharged for another capped request in the readiness of that cycle, and from
the next cycle on the OR covers it.

The entries' own status of that cycle keeps the capped bit as it was at such
a PRE or ACT, because the readiness never reads the bit of a bank that the
bundle latches or opens. This holds only while every eligible entry's copy of
its bank's open and latch bits equals pv_bnk's, which ``a_entry_bank_copy``
of pv_sch_chk checks. A bounded miter of the whole unit with and without the
update, at 4 read and 2 write entries and with the bank state as free inputs,
finds its first difference at the ports 11 cycles from reset, and only by
giving an eligible entry's bank a latch that the entry's copy does not have.

Each queue writes at most one entry a cycle, so one lookup port per queue
serves every new entry without a wait. The read-queue port takes the bank and
row from que_rq_new_bank and que_rq_new_row in the cycle the entry is written.
The write-queue port selects them from the view by the que_wq_alloc pulse, in
the first cycle the entry is valid.

Bank timers and bus rules reach the pick as registered codes, not as timer
values. The readiness stage forms them a cycle ahead from pv_bnk's and pv_bst's
``_ahead`` codes with the bundle of its cycle applied:

- per bank, one code that is the column code while the bank is open and the
  ACT code while it is closed, a PRE-legal bit, a bit that the PRE is legal in
  the last phase only, and a guard bit (the open row has a hit, or the latched
  row is wanted, in the current mode),
- per column class ``{write, rank, bg}``, the bus and spacing code,
- per bank, the bank code of an open bank joined with the code of its read
  class, for the read queue.

The read queue holds reads only, so its candidates select the joined code and
no class code. A write-queue candidate selects its bank's code and its class's
code, because the queue also holds RMW reads. Each candidate selects its
bank's bits in the pick, beside the feedback compares. A command in the pick
register excludes its bank from the pick, so the bank codes need nothing from
it.

The guard bits come from one bank decode of every entry, made from the
registered bank copy and shared with the per-rank summary of urgent reads. A
request that hits and a request to the latched row of a closed bank cannot be
the same request, so one OR per bank over both covers the guard. After a PREA
from pv_pwr the guard of a bank with hits stays up for one more cycle, which
only delays a PRE for another row.

Queues and tiers
~~~~~~~~~~~~~~~~

Each queue has a pick of its own (pv_sch_pick, once for the 64 read-queue and
once for the 48 write-queue entries) with its own age order (pv_sch_age, the
triangles of 2,016 and 1,128 flops). No age relation is kept between the
queues. In each queue the column, ACT and PRE picks form their candidate
sets, cut each set to its highest non-empty tier and take the oldest entry
left (pv_sch_win). The tiers, highest first:

- the guarded request, in the ACT pick only,
- age-capped requests of the high class,
- the other age-capped requests,
- requests of the high class,
- the rest.

A request is of the high class when its QoS is at or above
``QOS.CLASS_THR``. Class and age cap are registered with the readiness, from
the queue view of the cycle before the pick, or for a read entry written in
that cycle from ``que_rq_new_qos``. A row hit
goes ahead of a miss without a tier, because a hit is in the column pick and a
miss in the ACT or PRE pick. No order between candidates is formed per cycle,
and the age pick with its per-tier order is the only logic repeated for each
pair of candidates.

The tier cut is not placed in front of the age compare. Each queue's pick
forms a per-tier age order from flops, in which an entry sees only the older
entries that carry each of its own tier bits (age cap and class), and the
three picks share it. pv_sch_win then takes a candidate when no entry of that
order is in the set and no higher tier has a candidate, and the second check
runs beside the first. The guarded request wins on its own.

pv_sch_sel then takes one winner of each pick from the two queues. The winner
of the current mode's queue is taken, unless the other queue's winner is in a
higher tier or the current mode's queue has none. When both winners are
age-capped, of either class, the queues take turns, by a registered turn bit
per pick, so that a
capped read cannot starve behind a stream of capped writes in write mode, nor
a capped write behind reads. Requests eligible in both modes (age-capped
requests, RMW and scrub reads, and reads that hold back an aged write) sit in
their own queue's pick like any other.

Pick rules
~~~~~~~~~~

- A row hit needs the bank open in the same row and the demand words inside
  the open sectors.
- A sector or row miss gets a PRE with its mask, widened by the masks of other
  queued requests to the same bank and row seen in the same cycle. A PRE for a
  row conflict waits while a queued request in the current mode hits the open
  row, unless the conflicting request has reached the age cap.
- A request that arrives for the row about to be opened, between its PRE and
  its ACT, with a mask outside the latched one, gets a second PRE with the
  union.
- A closed bank's latch belongs to the row it was set for. A request to
  another row sends a PRE to it only when no request in the current mode is to
  the latched row, or at the age cap, so two rows never trade PREs on one
  bank. Such a request is never ready for an ACT, even when the latched mask
  covers its words, and its PRE latches the words of its own row alone.
- An age-capped request does not replace a latch set for another age-capped
  request, nor close the row opened from it, or opened for another age-capped
  request with no mask latched, before a column command has gone to the bank,
  while a request in the current mode wants that row. The capped mark above
  applies this rule, also to a request that reaches the cap after its row's
  PRE or ACT. Capped requests to
  different rows of one bank therefore take their ACTs and column commands in
  turn, also when tRAS is shorter than tRCD. A capped request may still
  replace a latch set for a request below the cap.
- The starvation guard's PRE needs no bank guard. A PRE to a closed bank adds
  to the latched mask, so the guard normally keeps fitting its latch, but a
  join or a merge can widen the guard past a latch set for another capped
  request. That request's ACT cannot be picked while the guard holds their
  rank, so the guard must be able to replace its latch.

Starvation guard
~~~~~~~~~~~~~~~~

pv_act refuses an ACT that would take the rank past 32 sector activations in
the window. Without a guard, cheaper ACTs could keep an 8-sector one waiting
forever. The guard names at most one request at a time:

- While no guard is held, an age-capped request whose ACT fails only for the
  window budget is admitted to the ACT pick. If it wins the ACT choice, it
  becomes the guard and no ACT is picked in that cycle.
- While the guard is held, every other ACT candidate of its rank is out of
  both picks, and the guard itself is out until its window bit is set. It then
  wins the ACT choice in either mode. ACTs to the other ranks go on meanwhile.
- The guard is released when its ACT is picked or when its entry is not a
  candidate in the current mode. A write held for an older read of its line
  is not one, and that read may need an ACT of the guard's rank.

sch_starve is high for the guard's rank while the guard does not fit in any
phase, and pv_act returns it as act_hold a cycle later. The pick keeps the
rank closed while either is high, which also covers the cycle after the
guard's ACT.

Feedback
~~~~~~~~

The pick of cycle N+1 applies every rule that the column command, the ACT and
the PRE in the pick register set for the next bundle:

- candidates of the same bank are left out,
- for the column command, the bus occupancy of its actual burst, the
  read-to-write and write-to-read turnarounds, the rank switch, tCCD_S and
  tCCD_L, by the candidate's relation to it (same rank, same bank group,
  read or write),
- for the ACT, tRRD_S and tRRD_L from the phase the ACT takes in the bundle,
  and its sector cost in the rank's window.

Each candidate keeps a 2-bit phase for the two rules whose phase the next
pick needs exactly: the column command's bank and class codes joined with the
code the column in between leaves its relation, and the ACT's bank code
joined with tRRD after the ACT in between. The winner's phase comes out of the
same one-hot select as its bank and index. Every other rule is one legal bit.
The pick joins the tRRD codes with the ACT in between once per rank and bank
group, and the phase of each closed bank takes its group's tRRD phase before
the candidates select. A candidate then selects one bank code and only the
legal bit of tRRD, and the PRE rule still sees the bank's own legal bit.
The window bit of a candidate is set when its cost fits from phase 0 with the
ACT in between charged, so an ACT that would fit only later in the cycle waits
a cycle and the ACT phase needs no window term.

The pick register keeps the column command's kind, phase and burst clocks,
and pv_sch_eff looks up the code it leaves each of the eight relations at the
start of the next pick. The lookup is kept out of the end of the pick, which
is the longest path of the unit. The tables never change under a valid pick
register, because a fill keeps issue closed in the cycle of the pick. The ACT
winner carries its phase and its cost. The cost shifts the window-fit bits of
its rank once, ahead of the per-candidate select, as a one-hot choice between
window bits that are first reduced to their phase-0 bit. The burst's bus
clocks and the ACT's cost are registered per entry with the readiness and
selected with the winner.

The bundle stage places the ACT one phase later when the column command takes
its earliest phase, so the next pick takes that placed phase for tRRD. A
widening PRE picked for the ACT's closed bank can form a pair with it, which
moves the ACT behind the PRE and opens the widened mask. The pair is decided
only in the bundle stage, so with such a PRE the next pick takes the last
phase and a cost of eight sectors. The next ACT may then wait longer than it
needs to, but it is never early. The same holds when the pair does not fit and
its ACT waits for a later cycle. Both are formed from the pick register at
the start of the next pick, so the phase and bank compares stay out of the
end of the pick.

An ACT or PRE whose only legal phase is the last one is not picked when the
column winner takes the last phase, because the bundle stage would drop it.
The check is made on the winners ahead of the pick register, so the next pick
is not fed a command that never issues. Each PRE candidate forms its bit for
the last phase only beside its other terms, from its bank's bit of the
readiness and its own closed bit, and the bit leaves the one-hot select with
the winner's bank and index. The check therefore needs no select by the
winner's bank at the end of the pick. ``a_pre_late_lookup`` in pv_sch_chk
asserts that the bit equals that lookup whenever there is a PRE winner.

Gates of the next cycle
~~~~~~~~~~~~~~~~~~~~~~~

A pick that the bundle stage drops is a lost command slot. The gates that used
to drop picks reach the pick a cycle early:

=================  ====  =============================================================
input              bits  effect on the pick
=================  ====  =============================================================
que_wq_rmw_room    1     an RMW or scrub read is picked only while it is high
rdp_skip_next      1     no read-queue read is picked while it is high
pwr_cmd_next       1     nothing is picked while it is high
pwr_block_next     4     no command to a rank whose bit is high is picked
=================  ====  =============================================================

The pick also keeps a rank closed while its pwr_rank_block bit is high, so a
released rank takes its first command in the cycle after its claim falls, as
it did before the gates came a cycle early.

The bundle stage keeps its own checks against the ``_now`` codes and the
issue gates. A few of them can only be known in the bundle cycle, and a pick
can still be dropped there:

- phy_rd_pause rises in the cycle after pv_phy sees a missing or unexpected
  beat, which nothing announces earlier, so a read picked in the cycle before
  is dropped.
- reg_upd_stop rises on an APB write, and the bundle of that cycle is dropped.
  This happens once per update.

pv_sch_chk counts picks and drops. An ACT that waits because its pair did
not fit is counted apart from the dropped ACT picks, so
``+SCH_ACT_DROP_LIMIT_PCT`` does not see it, and ``+SCH_PAIR_REPORT`` prints
the pairs picked and those of which only one command issued.

Queue fields of the bundle
~~~~~~~~~~~~~~~~~~~~~~~~~~

The bundle stage reads nothing from pv_que in its own cycle. The kind and
mask of the column command come from the pick register. The row, column, slot
and predicted words of the picked commands are read by their pick register
index from a copy of the view that pv_sch registers every cycle, which is the
view the pick was made from. The copy holds the valid bit, row, column and
moved words of every candidate and the slot and predicted words of every read,
and the bank is taken from the existing copy ``bank_q``.

The copy is exact for every picked entry. The pick takes no entry that is out,
so no join or merge changes a picked entry at the end of its pick cycle, and
in the bundle cycle pv_que changes no entry that is held in the column pick
register (see "Queue view"). A fill completes or frees only an entry whose RMW
read is in flight, and such an entry is never offered to the pick.
An RMW read in the pick register always has room for its fill (see "Queue
view"), so the bundle stage does not check que_wq_rmw either.
``a_pick_kept`` in pv_sch_chk asserts in every cycle that the entry in the
column pick register still has the kind and mask it was picked with.

The PRE mask is the union over the copy, so it leaves out a request that is
written or widened at the end of the pick cycle or in the bundle cycle, which
the view shows only from the cycle after. Such a request reads the latched
mask in its readiness and gets a second PRE with the union when its words are
outside it, as any request that arrives between a PRE and its ACT does. A
request whose column command issued in the cycle before cannot share the
PRE's bank, because the pick left that bank out.

The inputs that the bundle stage still takes in its own cycle all come from
the command group, pv_pwr, pv_rdp, pv_phy and pv_reg:

=================================  =========================================================
input                              why it is read in the bundle cycle
=================================  =========================================================
bnk_col_now, bnk_act_now,          the pick saw the rank and bus rules without the previous
bnk_pre_now, bst_col_now           bundle, so every command is checked against the timers
                                   of this cycle and placed in its phase
act_rrd_now, act_fit_now           the same for tRRD and the activation window
rank_open, issue_open              pwr_rank_block, pwr_cmd_valid and reg_upd_stop of this
                                   cycle, and the init and table gates
rdp_skip_rd                        the pick used rdp_skip_next, so this check only repeats it
phy_rd_pause                       rises without notice (see above)
pwr_cmd_valid, _rank, _addr        the pv_pwr command owns the bundle of its cycle
=================================  =========================================================

The bank state of the picked commands comes from pv_sch itself. The latches
of the ACT and PRE winners, each with its valid bit and whether it was set for
the winner's row, are read from the winners' own entries in pv_sch_st by the
pick register index, and the column winner's open sectors likewise. The ACT's
sector count is registered with the readiness and carried in the pick
register, so the window code is selected by flops alone, and whether the PRE
goes to a closed bank is the PRE winner's registered status. No 64-way select of pv_bnk's
state is left in the bundle stage.

The entries' status already holds the previous bundle, so the latches read
this way are those of the bundle cycle. The sector count and the closed bit
were registered with the readiness, a bundle earlier, and still hold because
the pick leaves out the banks of the commands in the pick register and pv_pwr
claims a rank before its first command. Between the readiness and the bundle
only a PRE of the same bundle can then change a winner's latch, which is the
widening pair, whose ACT is charged the PRE's mask. pv_sch_chk asserts at
every ACT outside a pair that the latch read and the sector count match
pv_bnk's latch, and that this latch was set for the ACT's row.

Tables of the timing registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Timing registers change only while issue is stopped for a register update, so
the codes that depend on them alone are kept in tables rather than formed by
adders every cycle. pv_sch_eff holds the column tables by ``{kind, phase,
burst clocks}`` for tCCD, tWTR and the data bus, 168 entries of 4 bits. Each
entry holds the timer a cycle after the command's bundle, saturated at 8
device clocks, from which both the code for the pick (one cycle on) and the
code for the readiness stage (two cycles on) follow, so one set of tables
serves both. The tables are filled in 8 cycles by 21 evaluators after reset
and again after every update, because the new values are copied in as
reg_upd_stop falls. The tRCD, tRAS, tRP, tRTP and tWR codes of pv_sch_rdy and
the tRRD codes of pv_sch_sel are filled in the same steps, one key of each
phase table and two tWR keys a step. Issue waits for the tables
(eff_ready), which after reset costs nothing because pv_pwr's init takes far
longer.

pv_sch enters write mode at the high watermark or when a write reaches the age
cap. It returns to read mode at the low watermark, or when no write can issue
and reads wait. Age-capped requests, reads that hold back an aged write under
the WAR rule, RMW reads and scrub re-reads are eligible in both modes.

Back-to-back column commands of one direction keep reloading the turnaround to
the other, so a rank hands the bus over by holds in pv_sch_rdy:

- While an urgent read hits, its rank takes no new writes. An age-capped
  write passes this hold once a read has been the rank's last column command.
- While an age-capped write hits, its bank allows the WR and a read has been
  its rank's last column command, the rank takes no new reads. Without it,
  capped reads that hit in turn would keep the capped write waiting until
  another capped request closed its row. Reads still issue while the write
  waits out tRCD, because a forced refresh can block the rank before then,
  and a hold from the ACT on would leave the rank no column command between
  two forced refreshes at the lowest tREFI.

Capped reads and capped writes of one rank therefore take the bus in turn.

Buffers and RAMs
----------------

===================  ===================  ==================================================
structure            size                 built as
===================  ===================  ==================================================
read queue           64 entries           flops, line CAM
write queue          48 entries           flops, line CAM
write buffer         48 lines             eight word lanes of fakeregfile_64x64, one read
                                          and one write port with bit write mask, 48 rows
                                          used. Byte valid and word poison bits in flops.
read buffer          128 lines            eight word lanes of fakeregfile_128x64, one read
                                          and one write port. Word error bits in flops.
predictor            512 x 8 bits         flops, a zero mask is empty
predictor history    16 lines             flops, line CAM
response tables      64 tags per port     flops in pv_port, linked per ID
copy FIFO            4 lines              flops in pv_rdp
return hold          2 lines              flops in pv_rdp, bursts waiting for the write port
RMW fill FIFO        4 lines              flops in pv_wdp
write beat store     64 x 576 bits        nine 64-bit lanes of fakeregfile_64x64 in pv_phy,
                                          enough for a WRLAT of up to 255 nCK
===================  ===================  ==================================================

Every RAM sits behind ``pv_ram_1r1w``. With ``PV_ASAP7_MACROS`` defined, as in
synthesis and layout, it maps a RAM of 128 words of 64 bits to
fakeregfile_128x64 and one of at most 64 words of 64 bits to fakeregfile_64x64,
and keeps any other shape in flops. Simulation builds without the define keep
every RAM in flops.

Flow control
------------

Nothing on the DFI read return path can stall. Every AXI read line takes a
read-buffer slot when it is inserted, so its data always has a place. RMW and
scrub reads take no slot, because their data goes to the fill FIFO of pv_wdp,
and pv_que keeps no more of them in flight than that FIFO holds.

A port may hold 32 of the 128 slots. A slot shared by coalescing counts
against every port that still has an undelivered response in it, and a port
joins a slot only below its cap. A stalled master therefore holds at most its
own share, and a port below its cap always finds a free slot.

The copy FIFO and DRAM returns share the write port of the read buffer. DRAM
returns win, and after a copy has waited 4 cycles pv_rdp asks pv_sch to skip
read column commands until it is written. Write bursts win the write buffer's
read port over copies. A read whose copy had to wait repeats its CAM lookup
and coverage check before it copies, because the entry may have been drained
and reused meanwhile.

A port stages one write line. When the write queue has no free entry and the
line would not merge, the line waits and WREADY falls. Every AXI ready is a
flop, set from the port's own state of the next cycle, so no ready depends on
another unit in the same cycle. A read waits at the
port while its 64 tags are in use.

Timing and latency registers are shadowed. On an update pv_reg raises
``reg_upd_stop``, pv_sch and pv_pwr stop issuing, and the copy is made once
the data path is empty. The read latency must not move under traffic, because
read beats are matched to their bursts by time alone.

Synthesis
---------

``make synth`` maps every unit as a design of its own in the OpenROAD flow on
ASAP7, with the short ABC area script, and times each netlist with OpenSTA at
the slow (SS) and fast (FF) corners. ``syn/unit.sdc`` gives every unit a
2.5 ns clock and splits each net between two units into a sender and a
receiver share of the cycle (see "Interface timing split" below). The
flow's area script does not rebalance logic, so every read-side select over
queue entries or buffer slots is written as an indexed part-select or a wide
AND-OR reduction, never as a loop that updates its result one candidate at a
time, which maps to a chain as long as the loop. Before placement only data
pins are timed, and wires are not modelled.

Every unit is mapped flat except pv_sch, which keeps its submodules
(``HIER_UNITS`` in ``syn/Makefile``), so that ABC maps each of them on its own.
``make -C syn synth-top``, the last step of ``make synth``, maps pv_top with
every unit kept as hierarchy, times it with
``syn/constraint.sdc`` and lists the five worst paths that leave a unit and
end in a unit.

========  =======  ==========  ==========  ==========  ==========  ==========================================
unit      cells    area (um2)  setup SS    TNS SS      hold FF     worst path at SS
                               (ps)        (ps)        (ps)
========  =======  ==========  ==========  ==========  ==========  ==========================================
pv_port   58,788   7,802       131         0           -26         ``rdp_lrd_ready`` to the release FIFO count
pv_msk    40,752   5,588       151         0           -26         ``rdp_free_valid`` to ``msk_ar_ready``
pv_que    79,779   10,512      18          0           -26         ``wdp_word_any`` to ``que_wq_mask``
pv_wdp    56,626   8,946       101         0           -32         ``wdp_word_any`` flop to its port
pv_rdp    87,864   13,814      101         0           -26         ``rdp_skip_rd`` flop to its port
pv_sch    360,449  38,642      -36         -1,039      -17         ``bnk_act_now`` through the bundle
                                                                   stage to ``sch_cmd_valid``
pv_bnk    42,187   5,321       95          0           -17         ``sch_pre_row`` to ``bnk_lat_row``
pv_act    49,873   5,484       14          0           -26         ``sch_cmd_addr`` to ``act_fit_now``
pv_bst    17,889   1,974       101         0           -26         ``bst_rank_quiet`` flop to its port
pv_phy    30,285   6,819       103         0           -27         ``sch_col_phase`` to ``col_phase_q``
pv_pwr    4,574    547         64          0           -26         ``pwr_cmd_next`` flop to its port
pv_reg    8,374    1,136       89          0           -26         ``sch_quiet`` to ``reg_cfg``
========  =======  ==========  ==========  ==========  ==========  ==========================================

The table is from ``make synth`` (the unit mappings, not ``synth-top``) on
the current RTL. The row of pv_que is from ``make -C syn unit-pv_que``, the
same mapping of that unit alone. Before placement the worst hold slack at FF
of every unit is the removal check of its reset port over an ideal net, with
no hold buffer yet. The layouts meet it (Layout, below).

Every unit was mapped by ``make synth`` and timed under the interface split
below. The figures near 100 ps are the margins built into the shares. On
the mapping before the retiming described below, the worst path from a flop
to a flop had between +581 ps (pv_act) and +1,895 ps (pv_reg) in the units
that met their split, and it has not been listed again. pv_wdp keeps 130 ps
from the column command since its drain clear is applied after the word
reductions (it had 13 ps), and pv_bnk 201 ps
from ``sch_cmd_*``. pv_port is instantiated four times. pv_que keeps 18 ps
on the word flags that pass through it to the write entry's view, where the
mapping before had -20 ps, and pv_sch misses its split
on the paths from pv_bnk's ``_now`` codes through the bundle stage (see
"Interface timing split"). With the bundle stage before the current one,
pv_sch mapped to 295,633 cells with -372 ps. pv_bst drives its column codes from flops of their own
since the share of ``bst_col_now`` fell from 410 to 300 ps.

``make -C syn synth-top`` maps pv_top whole, pv_sch included, to 1,037,695
cells, 327,716 of them in pv_sch. Its clk group has +303 ps of setup slack at
SS and -1.7 ps of hold at FF. This is the tree before the last change of
pv_wdp (the drain clear applied after the word reductions), with the per-bank
column compare of pv_bnk, the column codes of pv_bst in flops and the
counted ACT cost of pv_sch. These are the five worst paths that leave one
unit and end in another:

=====  ===============================  ======================================
slack  from                             to
(ps)
=====  ===============================  ======================================
+418   pv_sch, ``pick_pre_index[4]``    pv_act, ``act_fit_ahead[11]``
+420   pv_sch, ``pick_pre_index[4]``    pv_act, ``act_fit_ahead[20]``
+422   pv_sch, ``pick_pre_index[4]``    pv_act, ``act_fit_ahead[68]``
+423   pv_sch, ``pick_pre_index[4]``    pv_act, ``act_fit_ahead[53]``
+423   pv_sch, ``pick_pre_index[4]``    pv_act, ``act_fit_ahead[67]``
=====  ===============================  ======================================

All five run from the pick register of pv_sch through the bundle stage into
the window-fit flops of pv_act. The worst path of the clk group (+303 ps)
stays in pv_sch, from the same pick register to the burst clocks of the
readiness registers. The mapping before these changes had 1,028,661 cells,
318,220 in pv_sch, and +363 ps, from the pick register to ``act_fit_now``. The worst hold path at FF (-1.7 ps) runs from the write stage of pv_rdp
into a read-buffer macro and is left to hold repair after clock tree
synthesis. The mapping before the bundle stage read the winners' own status
had 1,002,884 cells, 294,075 in pv_sch, and +83 ps, on the paths from the
same pick register through the bundle into the PRE timers of pv_bnk. The
first mapping of that RTL had a flop without reset in pv_que, whose D input
the unbuffered reset net reached through logic, so that path fell into the
clk group with -257,847 ps. The flop now resets (``known_issues.rst``).

The mapping before had -311 ps, on paths from the refresh rank register of
pv_pwr through ``pwr_block_next`` into the candidate sets of the pick, and
-297 ps from the pick register through the command bundle into pv_act's
tRRD timers. Since then pv_pwr drives its gates from flops, pv_que drives
the out bits and the write entry's terms from flops, pv_act applies the
issued ACT in its last gates, and the pick forms the column relation codes
and the ACT placement from the pick register at the start of the next pick
("Feedback" and "Queue view, pv_que to pv_sch"). Before the queue view
came from the entry flops, pv_top had 974,439 cells and -716 ps, and all five
worst paths ran from stage 3 of pv_que's read insertion through the entry
logic of the read queue (1.35 ns) and the view into the pick. The first
mapping with pv_sch inside had -1,448 ps on the same start point through the
bundle stage into the class timers of pv_bst, and 983,420 cells.

Before placement the reset nets are unbuffered, so the asynchronous group is
left out. pv_wdp and pv_rdp include eight
fakeregfile_64x64 and eight fakeregfile_128x64 macros. The first run, before
the read-side selects were rewritten, had pv_rdp at -514 ps (a 128-long chain
selecting the mask of a done slot) and pv_bst at -412 ps (the burst length
recomputed from the issued command word in front of every timer adder).
pv_bst then took 1,522 ps from ``sch_cmd_addr`` to its class timers, through
the burst length adders and a compare in each timer, at 12,037 cells and
+194 ps. With the load tables it takes 846 ps, at the cost of 5,621 more
cells.

pv_act was 32,541 cells with +261 ps while ``act_fit_now`` was formed from
the window heads in its own cycle, 1.49 ns from the flops to the output. The
registered codes take it to 41,796 cells (``make -C syn unit-pv_act``). The
output is now 89 ps from the clock at SS. The issued ACT reaches the new
flops 0.97 ns after its input delay, with +742 ps of slack, and the worst path
into them from flops has +581 ps.

pv_act then took 1,408 ps from ``sch_cmd_addr`` to its tRRD timers. With the
issued ACT selecting precomputed loads and window shifts in the last gates,
it maps to 49,873 cells and takes 986 ps from
``sch_cmd_addr`` (to ``act_fit_now``) and 972 ps from ``sch_act_mask`` (to
``act_fit_ahead``, 1,175 ps before). ``act_rrd_now`` leaves at 185 ps. Yosys
equivalence checking (``equiv_make``, ``equiv_simple -seq``,
``equiv_induct``) proved every register and output equal to the previous
pv_act.

pv_bnk was at 177,775 cells and -2,266 ps while it applied the phases of a
bundle one after another, and at 41,603 cells and 757 ps with the parallel
update before the ACT mask lookup and the column compare were shared across
the banks. Sharing changed no function, which Yosys equivalence checking
proved.

pv_rdp was 206,614 cells while it took four read bursts a cycle. Sized for
two, with the line data held only in the decoded window, the write stage, the
hold register and the copy FIFO, it mapped to 91,597 cells and then, with
one-hot slot lookups, per-port slot tables and no reset on slot bookkeeping,
to 82,511. That version held one waiting burst and overflowed under mixed
traffic. The hold stage of two entries that the w + 2 bound needs, a second
entry lookup of the slot's copy mask and the second completion source of the
write channel bring it to 87,864 cells (``make -C syn unit-pv_rdp``, table
above), after assembly from even start lanes only saved one level of the beat
shifters.
That is within its budget of 90,000, which counts the second hold entry. Its hold figure at FF is -2 ps before
placement, on the write-stage flops that drive the data pins of the
read-buffer macros directly, and is left to hold repair after clock tree
synthesis. The pv_phy row predates its read hand-off shrinking to two bursts.

``make -C syn generic-<unit>`` counts the Yosys generic gates of a unit per
submodule before mapping (``synth -noabc``). For pv_sch it gives 251,993
cells, 15,012 of them flops, and took 102 s on a loaded machine. It gave
248,228 cells before the bundle stage read the winners' latches from
pv_sch_st.
Each row below counts a module's own cells, without its submodules, and a
pick's row includes its three pv_sch_win instances. Before the per-queue pick
the unit had 487,745 cells, 269,385 of them in a pick over all 112 candidates
with a 112 x 112 priority matrix, and 58,326 in two copies of the column tables
built by adders every cycle.

===================  =============  =======
pv_sch submodule     generic cells  flops
===================  =============  =======
pv_sch_pick, reads   63,698         0
pv_sch_pick, writes  49,360         0
pv_sch_sel           1,891          98
pv_sch_eff           6,411          676
pv_sch_age, reads    6,048          2,016
pv_sch_age, writes   3,384          1,128
pv_sch_rdy           53,058         3,188
pv_sch_st            30,589         2,416
pv_sch_out           23,442         0
pv_sch itself        14,112         5,490
===================  =============  =======

Each pick row splits into its three age picks (3 x 9,086 and 3 x 5,278) and its
per-candidate logic. Most of the latter is the selects of registered per-bank
codes by the candidate's bank. In the read-queue pick the 3-bit bank code
takes 13,300 cells, 10,400 of them for its phase bits, and the PRE-legal and
guard bits 4,000 and 4,200. We measured these by synthesizing the pick on its
own with one select taken out at a time. Before the read class was joined into
a per-bank code in pv_sch_rdy and the tRRD phase into the code of each closed
bank, the unit had 255,928 cells and the picks 74,569 and 51,304.

The copy of the view that the bundle stage reads (see "Queue fields of the
bundle") adds 4,544 flops to pv_sch itself, 112 of them with reset, and took
pv_sch itself from 7,771 to about 12,400 generic cells while pv_sch_out went
from 21,691 to 20,437. The queue view from the entry flops took pv_sch_st from
34,621 to 30,589 cells, because its lookup no longer waits for a taken port,
and pv_sch itself from 12,443 to 14,000 for the selects of the new-entry port.
The capped mark's OR per bank over the candidates and its select by each
entry's bank took the unit from 295,977 to 326,953 generic cells, pv_sch_rdy
from 60,428 to 83,436 and pv_sch_st from 33,363 to 41,331. The unit has not
been mapped since.

For pv_que, ``make -C syn generic-pv_que`` gives 76,293 cells, 10,973 of them
flops, counted per module as for pv_sch:

===========================  =============  =======
pv_que submodule             generic cells  flops
===========================  =============  =======
pv_que_rq                    41,407         5,504
pv_que_wq                    27,896         3,855
pv_que_wins                  4,643          1,417
pv_que_rins                  1,558          145
pv_msk_arb with pv_arb_rr    780            48
pv_que itself                9              4
===========================  =============  =======

Before the view came from the entry flops, pv_que had 74,797 cells, 44,709 of
them in pv_que_rq. Before the ready and RMW bits reduced the word flags beside
the write masks, it had 75,371 cells, 26,208 of them in pv_que_wq and 825 in
pv_que itself, which gated the word flags of every entry for the read
insertion.

Interface timing split
~~~~~~~~~~~~~~~~~~~~~~

A net between two units must leave its sender, cross the wire and reach a
flop or macro pin of its receiver within one cycle. We allow 250 ps for the
wire and split the other 2,250 ps into a sender share S and a receiver share
R = 2,250 - S. In the SDC of a unit on its own, an input then has a maximum
input delay of S + 250 ps and an output a maximum output delay of
2,500 - S ps. A signal that passes straight through a unit, from an input to
an output, must fit in the R of its input plus the S of its output less
2,500 ps. For hold, a receiver assumes that an input may change right at the
edge (a minimum input delay of zero), and a sender holds its outputs 20 ps past
the edge (a minimum output delay of -20 ps) to cover the skew between the clock
trees of two units. A path that passes straight through a unit is not checked
for hold in that unit, because it runs from the sender's flop to the
receiver's, whose trees differ by that one skew, and the sender's 20 ps
already cover it. The reset ports of a unit take the input delays of a sender
flop in the synchronizer of pv_top, so the release is timed as recovery and
removal, and only the reset pins of pv_top are false paths. The APB clock is
timed at 100 MHz. Paths between ``pclk`` and the core clock are not checked for
hold and are bounded to one core period without clock latency in each
direction, which covers the held request and response of pv_reg and the first
stage of every synchronizer. Chip pins (AXI, DFI,
APB, ``pwr_sr_req``, ``pwr_sr_ack`` and ``irq``) keep 30% of the period on
each side, as in ``syn/constraint.sdc``, so that a unit and pv_top agree. A
port that no row of the table names falls to the same 30%, and
``syn/unit.sdc`` keeps its name in ``default_ports``. On the current
netlists these are the chip pins only. Before the split every port had 30%
on each side, so a sender and a receiver together could use 140% of the cycle
and a unit that met its own SDC could still fail inside pv_top.

``syn/unit.sdc`` holds the split as one list of port globs and sender shares,
where the first match wins. ``make -C syn ports DESIGN=<unit>`` runs
``syn/ports.tcl`` on a mapped unit at SS with every port delay at zero. For
each port group it reports the sender figure s, the latest arrival at an
output from the clock, and the receiver figure r, the longest path from an
input to a flop or macro pin including setup. It also lists every path from
an input straight to an output. The figures below were measured on the unit
netlists of ``make synth``, every unit but pv_sch, which had no netlist. The
s and r of a row are the largest over its signals and receivers.

We chose the shares as follows:

- Between two measured units S lies between s and 2,250 - r. We gave the
  sender, the receiver and every unit that passes the signal straight on
  equal margins as far as the straight paths allow, raising the smallest
  margin first. S was then rounded to 10 ps, and neighbouring signals were
  merged where every margin stayed above 125 ps.
- A net into pv_sch gets its s plus 100 ps, rounded up to 10 ps, so that the
  pick keeps the rest of the cycle. The same holds for the nets that pv_pwr
  passes straight on to ``pwr_block_next`` and ``pwr_cmd_next`` (``reg_*``,
  ``bnk_rank_*``, ``bst_rank_quiet`` and ``que_rank_pend``). The queue view
  (``que_rq_*`` and ``que_wq_*``) gets 300 ps, just above the 89 to 250 ps
  that pv_que's flop-driven outputs measure, because pv_que is to drive the
  view from its entry flops.
- An output of pv_sch gets 2,250 - r - 100 ps, rounded down to 10 ps, so that
  every receiver keeps 100 ps over its figure. ``sch_pick_col_*`` is the
  exception. pv_que passes it straight on to ``que_rins_slot`` in 458 ps, so
  it gets 450 ps, which leaves 72 ps on that path. It comes from the pick
  register.

======================================  ========  ========================  ======  ======  ======  ======
signals                                 from      to                        S (ps)  R (ps)  s (ps)  r (ps)
======================================  ========  ========================  ======  ======  ======  ======
``reg_*``                               pv_reg    every other unit          250     2,000   147     1,087
``port_ar_valid``, ``port_ar_qos``      pv_port   pv_msk                    280     1,970   108     599
``port_ar_mask``                        pv_port   pv_msk                    1,440   810     776     140
``port_ar_*``                           pv_port   pv_msk                    1,120   1,130   325     155
``msk_ar_ready``                        pv_msk    pv_port                   1,210   1,040   700     898
``port_aw_valid``, ``port_aw_qos``      pv_port   pv_que                    370     1,880   103     966
``port_aw_*``                           pv_port   pv_que                    1,100   1,150   99      154
``que_aw_ready``                        pv_que    pv_port                   1,520   730     713     480
``que_aw_done``                         pv_que    pv_port                   940     1,310   89      464
``msk_ins_kill``                        pv_msk    pv_que                    560     1,690   401     528
``msk_ins_line``                        pv_msk    pv_que                    750     1,500   124     882
``msk_ins_*``                           pv_msk    pv_que                    1,160   1,090   603     30
``que_ins_fail``, ``que_ins_wait``      pv_que    pv_msk                    1,570   680     982     383
``que_ins_wait_entry``                  pv_que    pv_msk                    1,190   1,060   495     373
``que_rins_port``, ``que_rins_tag``     pv_que    pv_port, pv_rdp           880     1,370   122     661
``que_rins_slot``                       pv_que    pv_port, pv_rdp           1,230   1,020   915     867
``que_rins_*``                          pv_que    pv_msk, pv_port, pv_rdp   1,470   780     968     616
``que_rq_new``                          pv_que    pv_sch                    1,330   920     1,332   931
``que_rq_new_mask``, ``_pred``          pv_que    pv_sch                    1,370   880     1,123   630
``que_rq_new_entry``                    pv_que    pv_sch                    790     1,460   260     927
``que_rq_new_bank``                     pv_que    pv_sch                    660     1,590   274     1,196
``que_rq_new_row``                      pv_que    pv_sch                    960     1,290   278     599
``que_rq_new_qos``                      pv_que    pv_sch                    1,090   1,160   190     258
``que_wq_ready``, ``que_wq_rmw``        pv_que    pv_sch                    680     1,570   378     1,352
``que_wq_rmw_mask``                     pv_que    pv_sch                    520     1,730   249     1,302
``que_wq_mask``                         pv_que    pv_sch                    480     1,770   147     1,273
``que_rq_*``, ``que_wq_*``              pv_que    pv_msk, pv_sch            300     1,950   194     1,745
``que_wm_entry``                        pv_que    pv_wdp                    1,060   1,190   924     1,046
``que_wm_valid``, ``que_wm_alloc``      pv_que    pv_wdp                    1,300   950     772     586
``que_wm_*``                            pv_que    pv_wdp                    960     1,290   99      447
``que_cpy_entry``                       pv_que    pv_wdp                    920     1,330   462     878
``que_cpy_*``                           pv_que    pv_wdp                    1,590   660     950     250
``que_rank_pend``                       pv_que    pv_pwr                    190     2,060   89      579
``que_scrub_drop``                      pv_que    pv_reg                    1,140   1,110   89      51
``port_lrd_valid``                      pv_port   pv_rdp                    380     1,870   222     1,206
``port_lrd_slot``, ``port_rel_*``       pv_port   pv_rdp                    700     1,550   101     1,009
``rdp_slot_done``                       pv_rdp    pv_port                   850     1,400   94      635
``rdp_cpl_valid``, ``rdp_cpl_slot``     pv_rdp    pv_port                   610     1,640   103     1,130
``rdp_cpl_*``, ``rdp_lrd_*``            pv_rdp    pv_port                   1,050   1,200   374     1,069
``rdp_free_valid``, ``rdp_port_room``   pv_rdp    pv_msk, pv_que            250     2,000   117     630
``rdp_free_slot``, ``rdp_cfifo_ready``  pv_rdp    pv_que                    580     1,670   98      500
``rdp_scrub_valid``                     pv_rdp    pv_que                    580     1,670   89      359
``rdp_scrub_*``                         pv_rdp    pv_que                    1,120   1,130   93      105
``rdp_fill_data``, ``rdp_fill_ue``      pv_rdp    pv_que, pv_wdp            1,530   720     917     357
``rdp_fill_mask``                       pv_rdp    pv_que, pv_wdp            1,530   720     402     366
``rdp_fill_*``                          pv_rdp    pv_que, pv_wdp            1,000   1,250   415     598
``rdp_skip_rd``                         pv_rdp    pv_sch                    190     2,060   89      -
``rdp_skip_next``                       pv_rdp    pv_sch                    430     1,820   326     -
``rdp_ce_*``, ``rdp_ue_*``              pv_rdp    pv_reg                    1,100   1,150   104     178
``wdp_word_*``                          pv_wdp    pv_que                    190     2,060   89      847
``wdp_wr_stall``                        pv_wdp    pv_que                    440     1,810   255     691
``wdp_fill_done*``, ``wdp_wb_valid``    pv_wdp    pv_msk, pv_phy, pv_que    780     1,470   103     793
``wdp_cpy_*``                           pv_wdp    pv_rdp                    1,130   1,120   218     307
``wdp_wb_beats``                        pv_wdp    pv_phy                    1,430   820     797     179
``sch_cmd_rank``                        pv_sch    pv_act, pv_bnk, pv_bst,   1,250   1,000   -       894
                                                  pv_phy
``sch_cmd_*``, ``sch_act_valid``        pv_sch    pv_act, pv_bnk, pv_bst,   1,250   1,000   -       986
                                                  pv_phy, pv_reg
``sch_act_mask``                        pv_sch    pv_act, pv_reg            1,230   1,020   -       972
``sch_pre_row``                         pv_sch    pv_bnk                    1,960   290     -       195
``sch_starve``                          pv_sch    pv_act                    2,120   130     -       30
``sch_quiet``                           pv_sch    pv_reg                    1,840   410     -       302
``sch_col_valid``, ``sch_col_kind``     pv_sch    pv_phy, pv_que, pv_wdp    1,700   550     -       443
``sch_col_entry``                       pv_sch    pv_que, pv_wdp            1,700   550     -       392
``sch_col_*``                           pv_sch    pv_phy, pv_wdp            2,090   160     -       57
``sch_pick_col_*``                      pv_sch    pv_que                    450     1,800   -       785
``bnk_*_ahead``                         pv_bnk    pv_sch                    440     1,810   332     -
``bnk_*_now``                           pv_bnk    pv_sch                    400     1,850   298     -
``bnk_rank_*``                          pv_bnk    pv_pwr                    190     2,060   89      626
``bnk_*``                               pv_bnk    pv_sch                    220     2,030   115     -
``act_rrd_now``                         pv_act    pv_sch                    310     1,940   207     -
``act_*``                               pv_act    pv_sch                    190     2,060   89      -
``bst_col_now``                         pv_bst    pv_sch                    300     1,950   89      -
``bst_col_*``                           pv_bst    pv_sch                    410     1,840   120     -
``bst_rank_quiet``                      pv_bst    pv_pwr                    190     2,060   89      565
``pwr_block_next``                      pv_pwr    pv_sch                    200     2,050   94      1,280
``pwr_cmd_next``                        pv_pwr    pv_sch                    250     2,000   146     1,246
``pwr_rank_block``                      pv_pwr    pv_sch                    190     2,060   89      1,591
``pwr_cmd_*``                           pv_pwr    pv_sch                    320     1,930   218     -
``pwr_init_done``                       pv_pwr    pv_reg, pv_sch            230     2,020   149     137
``pwr_init_start``, ``pwr_cke``         pv_pwr    pv_phy                    1,160   1,090   139     30
``pwr_dram_rst_n``                      pv_pwr    pv_phy                    1,160   1,090   94      30
``pwr_quiet``, ``pwr_sr_active``        pv_pwr    pv_reg                    1,100   1,150   89      277
``pwr_pd_rank``                         pv_pwr    pv_reg                    1,100   1,150   138     154
``phy_rd_pause``                        pv_phy    pv_sch                    230     2,020   126     -
``phy_rd_lanes``                        pv_phy    pv_rdp                    810     1,440   98      725
``phy_*``                               pv_phy    pv_pwr, pv_rdp, pv_reg    1,100   1,150   104     303
======================================  ========  ========================  ======  ======  ======  ======

The rows of pv_sch's inputs and of the new-entry port were measured again on
the netlists of ``make -C syn unit-pv_que`` and ``unit-pv_sch`` after the
queue view moved to the entry flops. For the new-entry port, s counts the
paths from ``wdp_word_*``, which arrive at 690 ps. The port feeds only the
readiness registers, which take 931 ps from ``que_rq_new``, so that row
misses by 13 ps and every other row of the port closes.

The rows of pv_pwr's ports were measured again on the netlist of
``make -C syn unit-pv_pwr`` after its gates to pv_sch became flops. No input
of pv_pwr reaches an output any more, and the gates now take s + 100 ps.

pv_que takes ``rdp_fill_ue`` and ``rdp_fill_mask`` at the 1,530 ps share of
their rows. There they feed the scrub-word flops of the write queue and the
view flops that note whether an entry has scrub words. The r of both rows is
that of pv_que, 357 and 366 ps at SS (``make -C syn unit-pv_que``), against
41 ps in pv_wdp.

The pick of pv_sch took 1,914 to 2,067 ps from any input that gates a
candidate, when the relation codes of the column command were selected at
the end of the pick. With the selection at the start of the next pick it
takes 1,823 and 1,824 ps from ``pwr_block_next`` and ``pwr_rank_block``,
1,779 ps from ``que_wq_rmw``, 1,745 ps from ``que_rq_mask`` and 1,845 ps
from ``act_fit_ahead`` (``make -C syn ports DESIGN=pv_sch``), so every such
input had to reach pv_sch within about 640 ps of the clock, wire included.

With the late PRE bit carried by each PRE candidate ("Feedback") the pick
takes 1,627 ps from ``pwr_block_next``, 1,578 ps from ``que_wq_rmw`` and
1,820 ps from ``act_fit_ahead``. With the per-tier age order as well
("Queues and tiers") it takes 1,280, 1,352 and 1,483 ps, and 1,247 ps from
``que_rq_mask`` (``make -C syn ports DESIGN=pv_sch``). ``act_fit_ahead`` is
the slowest input of the pick, and ``que_wq_rmw`` keeps the least of its
share, 218 ps. The r column gives the current figures for the rows that
end in pv_sch alone. ``pwr_rank_block`` now ends in the readiness, through
the bundle stage.

With the registered view of "Queue view, pv_que to pv_sch", ``que_rq_out``
leaves pv_que at 133 ps (770 ps before), ``que_wq_out`` at 129 ps (601 ps),
``que_wq_rmw_room`` and ``que_wq_capped`` at 89 ps (282 and 306 ps), and the
word flags of pv_wdp leave their flops at 89 ps (242 and 255 ps).
``que_wq_ready``, ``que_wq_rmw``, ``que_wq_mask`` and ``que_wq_rmw_mask``
leave pv_que 301, 284, 207 and 214 ps after its own flops, well within their
shares, so the shares are set by the straight path from ``wdp_word_*``. The
netlist of ``make -C syn unit-pv_que`` gives these figures for that path,
timed with the unit SDC:

=====================  =======  =======  ========  ========
output                 allowed  delay    setup SS  setup SS
                       (ps)     SS (ps)  (ps)      before (ps)
=====================  =======  =======  ========  ========
``que_wq_ready``       240      222      18        3
``que_wq_rmw``         240      195      45        10
``que_wq_rmw_mask``    80       53       27        -20
``que_wq_mask``        40       22       18        18
=====================  =======  =======  ========  ========

Each bit of ``que_wq_rmw_mask`` is one complex gate from
``wdp_word_part`` and an inverter more from ``wdp_word_full``, and each bit of
``que_wq_mask`` one AND gate, and neither drives anything but its port. The
mapping before had the mask gates shared with the read insertion and the
reductions of ``que_wq_ready`` and ``que_wq_rmw``. These now reduce the
partial words and the open scrub words apart, each gated by a flop of its
own, because the area mapping chained a single reduction over all sixteen
terms into four OR gates of 55 to 75 ps each, 46 ps over the share.

The command bundle still misses the split, by less. pv_act took 1,408 ps from
``sch_cmd_addr`` to its tRRD timers, and with the late select it takes
986 ps, which is now the largest receiver figure of ``sch_cmd_*``. pv_bnk
takes 799 ps.
``sch_cmd_*`` get 1,250 ps and ``sch_act_mask`` 1,230 ps, which leaves every
receiver its figure. We left the shares as they were.

pv_sch formed ``sch_cmd_addr`` 1,375 ps after its pick register and up to
1,622 ps after ``bnk_lat_valid`` entered, through a 64-way select of pv_bnk's
latch by the ACT's bank, a popcount and the window-fit lookup. The bundle
stage now reads the winners' latches and the ACT's sector count from pv_sch's
own flops (see "Queue fields of the bundle"), places every command as a
one-hot phase vector, places the ACT and PRE for each of the five outcomes of
the column command, and selects the late codes of pv_bnk, pv_bst and pv_act
by one-hot decodes of the pick register, each turned into a vector of legal
phases before the codes are joined. Its worst output from the pick register
is ``sch_act_mask`` at 1,097 ps. What is left are the paths that pass straight
through, from a ``_now`` code to the bundle. The mask charged to pv_act used
to wait for the column command's outcome, 694 ps from ``bst_col_now``
(-124 ps). It is now selected by whether the ACT waits for its pair, which
reads the ACT's own codes only. ``bst_col_now`` left a compare of pv_bst's
timer flops at 292 ps, so its share fell from 410 to 300 ps. pv_bst now
computes both column codes from the next state of its class timers and holds
them in 160 flops, and the codes leave at 89 and 120 ps (``make -C syn
ports DESIGN=pv_bst``).

Under this split pv_sch on its own had -68 ps of setup slack at SS
(TNS -2,612 ps, 322,763 cells) on two paths:

- ``que_rq_new`` (1,580 ps at the port) through the new entry's bank status
  in pv_sch_st to the ACT cost in the readiness registers, -68 ps. The cost is
  a popcount of the looked-up latch, which ABC maps to a chain whether it is
  written as a sum or a tree.
- ``bnk_act_now`` (650 ps at the port) through the ACT's placement to
  ``sch_cmd_rank`` and ``sch_cmd_addr``, -64 ps.

The ACT cost and the burst clocks of an entry are now counted twice, once from
the entry's own status and once from the lookup port of the entry written in
this cycle, and the write pulse selects after the count. The counts are
written as gates, because Yosys otherwise shares one adder between the two
sources and puts the select back in front of it. The clk group then has
+87 ps, with the new-entry path at +193 ps. The second path was not changed,
but pv_sch_out, whose RTL is the same, mapped to 32,383 cells instead of
37,641 and has -104 ps on it (TNS -5,622 ps, ``make -C syn unit-pv_sch``,
325,895 cells, hold +35 ps at FF). A late select of precomputed ACT and PRE
placements by pv_bnk's ACT code, tried in the same round, took -104 ps on
this path and pushed ``bnk_pre_now`` to -56 ps, so it was not kept. The
current mapping has -35.5 ps (TNS -1,039 ps, 360,449 cells) from
``bnk_act_now`` through the bundle stage to ``sch_cmd_valid``, and all 49 of
its misses are outputs of the bundle. pv_bnk forms its ``_now`` codes from its
timers in logic. Registering them in pv_bnk would shorten the path.

The capped mark that follows a request reaching the age cap is set from a
per-bank OR of the capped requests that fit the open or latched row, and
every entry's status and ``rdy_pre_free`` read the mark in the same cycle.
The fit is formed from the entries held before this cycle's writes
(``cand_held``), with the read queue's eligibility taken from
``que_rq_valid``. Formed from the eligibility with the new-entry pulse in it,
as at first, the path ran from ``que_rq_new`` (1,580 ps at the port) through
the OR over 112 candidates and missed by 376 ps (TNS -48,033 ps, 252
endpoints, 112 of them ``rdy_pre_free`` and 61 ``bank_lat_capped_q``). A new
read never lands on a valid entry (``a_new_read_free`` of pv_que_chk), so the
two forms give the same fit.

Mapped flat at its layout depths, as its layout maps it (``make -C syn
unit-pv_sch PNR_DEPTHS=1``), pv_sch has 58,462 cells, -196 ps of setup at SS
(TNS -5,868 ps) and +215 ps at FF. All 96 paths that miss reach an output
from an input through the bundle stage, the worst from ``bnk_pre_now`` to
``sch_act_valid``. With the earlier fit the same mapping had -168 ps, four
of its misses at ``rdy_pre_free`` by 0.6 ps, and the bundle's RTL has not
changed in between.

The split leaves a path from ``bnk_*_now`` (650 ps) to ``sch_cmd_*`` and
``sch_act_valid`` (1,250 ps) 600 ps. In the mapped netlist the select of the
bank's code by the pick register's bank takes about 180 ps, the placement
about 400 ps and the select of the address words about 150 ps. ABC is not
given the port delays, so it buffers ``act_go``, which also reaches every
entry's status and the readiness codes, as a chain with the port at its far
end (five to six buffers, 250 to 300 ps). Timing repair in the layout can
rebuffer that net, but it cannot shorten the logic.

We tried two other forms of the placement, both issuing the same commands in
the same cycles. The first places the ACT and PRE for each of the five values
of each of the two bank codes and lets the codes select in the last gates. It
is proved equal to the current form by SAT at 8 and 6 entries, and mapped to
58,156 cells with -287 ps, because the 125-way select maps to OR4 and OR5
cells and loads the column outcome. The second selects by the two codes
within each column outcome first. It mapped to 57,710 cells with TNS
-11,066 ps and -130 ps on ``sch_cmd_addr``, against -143 ps, but had -296 ps on
``sch_act_valid``, at the end of a longer buffer chain. Neither was kept. The
speed script (``ABC_AREA=0``) on the current form gave -292 ps and 62,978
cells.

The bundle closes a loop within one cycle. pv_bnk's timers form the ``_now``
codes, the bundle reads them, and the timers take the bundle. The shares on
the loop (400, 600 and 1,000 ps, with two wires of 250 ps) fill the period,
and pv_bnk uses 799 ps of its 1,000 at synthesis (``make -C syn
unit-pv_bnk``). A fix must take the bank
codes out of the bundle's path:

- pv_bnk registers its ``_now`` codes, formed a cycle ahead for each outcome
  of the bundle, which moves the cost into pv_bnk's receiver share, or
- the bundle stops reading ``bnk_act_now``, ``bnk_pre_now`` and
  ``bnk_col_now`` and trusts the pick's bank codes, which are formed two
  cycles ahead with the bundle in between applied. This issues the same
  commands only if those codes are never looser than pv_bnk's for a picked
  command, which the drop counts of pv_sch_chk can measure and a proof over
  pv_sch and pv_bnk together must confirm.

The pick meets its share. It had -209 ps in the clk group while the late PRE
bit was looked up by the PRE winner's bank, and -8 ps from ``que_wq_rmw`` to
``guard_valid`` with the bit per candidate alone. The late PRE bit added
13,210 cells, and the per-tier age order took 3,744 of them back, because the
six age picks shrank by more than the two orders cost. The bundle stage took
17,804 more. The attempts before had -372 ps (TNS -34,212 ps) and -1,060 ps
(TNS -149,159 ps). Hold at FF is +35 ps. Every other unit meets its split.
Inside pv_top, where the paths between units have their real lengths and no
wire, see Synthesis above.

Scheduler budget
~~~~~~~~~~~~~~~~

pv_sch has a budget of 200,000 mapped cells. We split it over the submodules
of the per-queue pick from their structure, counting a 2:1 multiplexer, a
two-input gate and a flop as one cell each. The generic and mapped counts of
each row are from ``make -C syn generic-pv_sch`` and ``make -C syn
unit-pv_sch`` on the current RTL, with the late PRE bit per candidate, the
per-tier age order and the bundle stage that reads the winners' status.

===================  ========  =======  =======  ==================================================
submodule            budget    generic  mapped   estimate from
===================  ========  =======  =======  ==================================================
pv_sch_pick, reads   36,000    84,829   93,071   three age picks of 64 x 64 AND-OR (24,600),
                                                 per-candidate tRRD and window-fit selects and
                                                 feedback compares (9,000), winner fields (2,400)
pv_sch_pick, writes  25,000    62,139   73,910   three age picks of 48 x 48 (13,800),
                                                 per-candidate logic (6,800), winner fields and
                                                 the class select of RMW reads (4,400)
pv_sch_sel           6,000     1,827    1,670    two-way choices, turn bits, guard, pick register,
                                                 window-fit shift per rank and the phase checks
pv_sch_eff           4,000     6,411    6,126    168 table entries in flops, filled in sequence,
                                                 eight relation selects for each of two users
pv_sch_age, two      9,500     9,432    13,445   2,016 and 1,128 age flops with their set and clear
pv_sch_rdy           60,000    53,519   38,068   per-entry bank code, PRE and guard selects
                                                 (35,000), bank decode and the shared bank summary
                                                 (23,000 before sharing with the lookups),
                                                 per-entry classification, the read class joined
                                                 per bank (900)
pv_sch_st            31,000    30,589   43,164   unchanged
pv_sch_out           21,000    23,436   37,641   one-hot placement for every column outcome
pv_sch itself        7,500     14,112   15,668   candidate muxes, mode, class and the gate inputs
total                200,000   286,294  322,763
===================  ========  =======  =======  ==================================================

The table is of the RTL before the ACT cost of a written entry moved behind
its count. After it, ``make -C syn unit-pv_sch`` gives 325,895 cells, with
pv_sch_rdy at 42,871, pv_sch_st at 47,142 and pv_sch_out at 32,383. The
generic count was not rerun.

Inside pv_top (``make -C syn synth-top``), where ABC maps each unit of the
hierarchy with the same script, pv_sch came to 317,122 cells at the first
mapping of the per-queue pick and to 295,766 with the folds above and the
bundle-stage and livelock changes. Of these, the two picks with their
pv_sch_win instances hold 155,711 (183,601 before), pv_sch_st 43,606,
pv_sch_rdy 38,254, pv_sch_out 24,625, the two age triangles 13,445 and
pv_sch itself 11,991, of which about 4,500 are the flops of the view copy.

Both pick rows include their three pv_sch_win instances (18,822 and
10,461 mapped cells). Mapping made the unit 1.08 times larger than its
generic count rather than smaller. The unit is 82,274 generic and 105,099
mapped cells over its budget.

We sized the other ways of taking the per-bank selects out of the picks from
their structure, in generic cells:

- Registered per-entry copies of the selected codes in pv_sch_rdy cost the
  same multiplexers plus five flops an entry.
- Per-entry copies of the bank's three timers, loaded at allocation and on
  every command to the bank and stepped every cycle, need about 27 flops,
  three saturating steps and two compares an entry. That is about 230 generic
  cells against the 270 of the code and PRE-legal selects they replace,
  before a 30-bit timer lookup on each queue's port, and a mapped flop costs
  six to eight cells. The guard bit summarizes other entries and would stay a
  select.
- A registered one-hot class per entry turns each 32:1 select of a class
  code bit (31 multiplexers) into 32 ANDs and 31 ORs.
- Selecting the phases for the winner only, from its bank after the one-hot
  select, would remove about 10,400 cells from the read-queue pick and about
  10,000 from the write-queue pick. It puts a 64:1 select and the joins
  (about 9 levels) between the winner fields and the effect tables on the
  column path, so pv_sch_eff would have to select its tables by phase last.
  It has not been tried.

Scheduler loop at SS
~~~~~~~~~~~~~~~~~~~~

The loop runs from the pick register back to it in one cycle. We estimate it
in levels of simple ASAP7 cells at about 55 ps a level at SS, the rate at
which a 32-bit add takes 1.1 ns. This is an estimate from the RTL, not a
timing run.

=============================================================  ======
step of the column path                                        levels
=============================================================  ======
bank-code select (64:1) and, in the write queue, join with     9
the class code (32:1), from flops, beside the 5 levels of the
feedback compare and the 8:1 relation select
join with the code the column in between leaves                3
candidate set (readiness, usable, gates)                       1
tier mask: 64-wide OR of each tier and the select              5
age pick: AND, 64-wide NOR, AND                                5
winner fields, one-hot AND-OR over 64                          4
two-way choice                                                 2
effect tables selected by kind, phase and clocks, and joined   10
total                                                          39
=============================================================  ======

That is about 2.1 ns, and with clock-to-Q and setup about 2.25 ns of the
2.5 ns cycle. The ACT path is about as long: the window-fit shift by the ACT
in between (4-bit add and 16:1 select, 8 levels) and the per-candidate fit
select (5) reach the candidate set in 15 levels, and the winner's placed
phase needs 2 levels after the choice instead of the effect tables. A
candidate's phases pass the tRRD join of each closed bank (10 levels from the
pick register) and the 64:1 select, so the ACT phase is ready after 16 levels
and the column phase after 19. Both are before the winner fields select them,
at about 23. This estimate was made for the loop with the effect tables at
its end. They are now selected from the pick register at the start of the
next pick (see Feedback), beside the bank-code select, and the mapped figures
are in "Interface timing split".

Layout
------

pv_top does not route within the 24 GB of these machines (about 60,000 ASAP7
cells already take 18 GB in routing), so ``make pnr`` lays out each unit on
its own in the stock OpenROAD flow, from ``syn/config.mk`` and
``syn/unit.sdc``, one unit after another. ``syn/pnr_report.sh`` reads the
flow's metrics and times the routed netlist with its extracted parasitics and
propagated clocks at SS and FF. It also gives the run time and the peak
memory of the flow, which ``/usr/bin/time`` records. ``PNR_STAGE`` stops a
large unit early.

pv_que, pv_rdp and pv_sch are too large to route here at the product's
depths. Their layout takes smaller queues and buffers as top-level parameters
of the unit (``PNR_PARAMS_<unit>`` in ``syn/Makefile``, which the flow passes
to slang), from the same config and SDC. Simulation, synthesis and pv_top
keep the depths of ``rtl/include/pv_cfg.vh``.

========  ============================  ================  ================
unit      layout depths                 generic cells at  generic cells at
                                        layout depths     product depths
========  ============================  ================  ================
pv_rdp    32 read-buffer lines          36,703            67,757
pv_que    16 read and 12 write entries  18,821            71,349
pv_sch    8 read and 6 write entries    55,114            248,428
========  ============================  ================  ================

With the bundle stage that reads the winners' latches from pv_sch_st, pv_sch
is 53,749 generic cells at its layout depths and 251,993 at the product's
(``make -C syn generic-pv_sch``, with ``PNR_DEPTHS=1`` for the first). Mapped flat
at its layout depths on the current RTL it is 58,462 cells (``make -C syn
unit-pv_sch PNR_DEPTHS=1``).

At 32 lines each port may hold 8 lines, a quarter of the buffer as at 128,
and the line RAMs map to ``fakeregfile_64x64`` with the top address bit tied
low. At the default depths the generic netlist of pv_que and pv_rdp is the
same as before the parameters, and that of pv_sch has the same cells, with its
top level and ``pv_sch_out`` proved equal by Yosys.

Most of pv_sch does not shrink with the queues. About 33,000 of its generic
cells are the same at every depth, chiefly the per-bank codes of pv_sch_rdy
(about 10,000), the bank state that pv_sch_st looks up (7,400), the column
tables of pv_sch_eff (6,411) and the bundle stage in pv_sch_out (5,300). Each
read entry adds about 1,550 cells and each write entry about 1,600. Mapped
flat, as its layout maps it (the synthesis step of the flow with the depths
in ``VERILOG_TOP_PARAMS``), the unit comes to about nine tenths of its generic
count. Each mapping took less than 3 minutes and 1.4 GB.

=========  =============  ============  ==========
depths     generic cells  mapped cells  area (um2)
=========  =============  ============  ==========
16 and 12  78,250         70,933        8,140
8 and 8    58,385         52,179        5,927
8 and 6    55,114         50,439        5,657
8 and 4    51,846         47,475        5,307
4 and 4    45,659         41,416        4,584
=========  =============  ============  ==========

We lay pv_sch out at 8 read and 6 write entries. This is the largest pair
that maps to about 50,000 cells, the size of pv_act, which routed here in
12.4 GB, and it keeps the product's ratio of 4 to 3.

``make test-depths`` lints each unit at its layout depths with Verilator
``-Wall`` and slang, and runs its unit bench there, built with the same
parameters. It runs in CI. The rdp bench runs its 12 tests at 32 lines and
the que bench its 21 at 16 and 12 entries. The sch bench runs 40 of its 43
at 8 and 6 entries. The three left out need more queued requests than the
queue holds, and all three pass at the product's depths:

- ``sector_act_rate`` fills the read queue to reach its ACT rate. With 8
  entries the sectored rate is 1.17 times the full-row rate, and the test
  requires twice.
- ``guard_either_mode`` tops the read queue up to 48 reads every cycle. At 8
  entries the queue stays full, and its wide read never gets an entry.
- ``update_stop_both_queues`` queues 24 reads a round and raises the stop up
  to 37 cycles later. In the later rounds the 8 reads that fit have all issued
  by then, so no read is queued under the stop. Nothing issued under the
  stop, and every request issued exactly once.

At 16 entries ``wide_act_behind_narrow`` and ``two_ranks_starving`` used to
pass without checking anything, because their narrow reads filled the whole
queue and the 8-sector read never entered. Their fill levels now follow the
queue depth, and both fail when the wide read finds no free entry.

On the chip every unit hangs from one clock tree, balanced across all its
leaves, so the logic on the other side of a port is clocked when the unit's
own flops are, at either corner, within the 20 ps of skew that the minimum
delays allow. The port delays of ``syn/unit.sdc`` therefore start from the
clock's arrival at one flop of the unit, its reference pin (the first flop
clock pin of that clock by name). Before the tree is built this is the ideal
clock edge. After it, it is the propagated arrival at that pin, at the corner
being timed, so a unit's own tree and its neighbours' speed up together at FF.
Timing repair in the flow aims 30 ps past zero for setup and hold
(``PNR_SETUP_MARGIN`` and ``PNR_HOLD_MARGIN``), because the parasitics
extracted after routing are a little worse than the estimates that repair
works from.

Some units have more pins than the edge of a die holds on one pair of layers
at the common 40% utilization. pv_bnk (4,822 pins) is placed at 34%. pv_que
and pv_sch at their layout depths (5,533 and 6,367 pins) keep 40% and place
their pins on M6 and M7 as well as M4 and M5 (``PNR_PINS_H_<unit>`` and ``PNR_PINS_V_<unit>``). pv_phy
is placed at 30% for routing room between its nine macros.

A unit laid out only to placement (``PNR_STAGE=place``) is timed by
``syn/place_sta.tcl`` in OpenROAD, from the placement's estimated parasitics
with its clock still ideal. Setup repair in the
flow runs only after clock tree synthesis, so this figure comes before it.

Under the current ``syn/unit.sdc`` (Interface timing split) ``make pnr``
signs a unit off from ``syn/pnr_report.sh``, which reads setup and hold at
both corners and fails the unit on any negative slack or DRC violation. The
first three rows ran with the port delays taken from a virtual clock with a
fixed latency of 300 ps, which stood for the chip's tree at both corners.
The rows below them take the port delays from the reference pin. Each unit
kept the settings of its last try in the table further down, and the run
times were taken on a machine that also built and ran testbenches.

========  =====  ========  ======  ========  ========  ========  ========  ===  =====  =====  ======
unit      util   port      setup   TNS SS    hold SS   setup FF  hold FF   DRC  run    peak   result
                 clock     SS      (ps)      (ps)      (ps)      (ps)           (min)  (GB)
                           (ps)
========  =====  ========  ======  ========  ========  ========  ========  ===  =====  =====  ======
pv_pwr    0.45   fixed     46      0         44        201       -41       0    11     3.1    missed
pv_reg    0.47   fixed     48      0         54        202       -6        0    21     4.0    missed
pv_bst    0.48   fixed     19      0         70        180       -21       0    91     5.9    missed
pv_pwr    0.44   ref. pin  42      0         63        132       29        0    6      3.1    met
pv_reg    0.46   ref. pin  43      0         51        167       26        0    12     4.5    met
pv_msk    0.43   ref. pin  68      0         67        366       28        0    47     14.4   met
pv_bnk    0.40   ref. pin  1       0         71        97        34        0    110    15.6   met
pv_que    0.47   ref. pin  -26     -772      0         18        -10       0    41     10.1   missed
pv_que    0.47   ref. pin  0       0         61        29        27        0    32     10.1   met
pv_act    0.43   ref. pin  12      0         7         92        -3        0    96     13.9   missed
pv_act    0.43   ref. pin  12      0         33        80        9         0    20     14.4   met, ECO
pv_bst    0.47   ref. pin  27      0         53        128       29        0    29     6.5    met
pv_phy    0.34   ref. pin  34      0         22        85        8         0    54     16.9   met
========  =====  ========  ======  ========  ========  ========  ========  ===  =====  =====  ======

With the fixed port clock each unit missed hold at FF only on outputs that
leave a flop (``pwr_rank_block``, ``reg_cfg`` and ``bst_rank_quiet``),
because the unit's own clock is 55 to 77 ps earlier at FF than at SS while
the port clock was not. From the reference pin both sides move together, and
the flow's hold repair then meets every port of pv_pwr, pv_reg, pv_msk, pv_bnk, pv_bst and pv_phy. The recovery and removal checks
of the reset ports are met at both corners. pv_que, at 16 and 12 entries,
missed at its first attempt only on the word flags that pass straight through
it, by 26 ps of setup at SS from ``wdp_word_part`` to ``que_wq_rmw_mask`` and
by 10 ps of hold at FF from ``wdp_word_any`` to ``que_wq_mask``, on the RTL
before the write queue view was restructured. Its second attempt, on the
current RTL, meets setup with 0.3 ps at SS on ``que_wq_ready``. It ran under
the SDC that still checked a through path for 20 ps of hold inside the unit,
where it missed by 11 ps at FF, because a path with no setup slack left takes
no hold buffer. The routed netlist was then timed again under the current
``syn/unit.sdc``, which leaves the hold of such a path to the sender and the
receiver (Interface timing split), and the row gives that result.

The flow's hold repair keeps the setup margin of 30 ps at SS, so a port path
with little setup room can be left short of hold at FF. pv_act was left at
-3.1 ps of hold at FF from ``sch_starve[2]`` to ``act_hold[2]``, with +52 ps
of setup at SS on the same path, after its repair at CTS stopped with one
buffer on it. ``make -C syn eco-<unit>`` repairs hold on the routed unit
outside the flow and CI. It reads ``5_2_route.odb``, the routed unit before
the filler cells, with the SS and FF libraries as two corners, and repairs
hold with a margin of ``ECO_HOLD_MARGIN`` (10 ps) and no setup margin. The
new cells are then legalized, the changed nets rerouted incrementally, the
fillers placed again and the parasitics extracted as in the flow's final
step. The results go to ``eco/`` in the unit's layout build, where
``ECO=1 syn/pnr_report.sh`` times them. The hold margin is larger than
usual because the repair works from the global-route estimate, which gave
this path +1.2 ps at FF against -2.7 ps from the extracted parasitics. On
pv_act it inserted four hold buffers, and the unit then met setup and hold
at both corners with no DRC violation (the second row of pv_act above). The
detailed router took the whole unit again, so the step ran about as long as
the flow's routing, 20 minutes.

pv_sch at 8 and 6 entries was laid out once, on its RTL before the capped
mark was formed per bank and before the read hold of a capped write waited
for its bank, with 62,242 cells placed at 41%, and stopped in detailed
routing. After global routing the
flow's own timing at SS had -311 ps of setup (TNS -36,277 ps) from
``bnk_act_now`` through the bundle stage to ``sch_cmd_addr``, the stage that
misses in the unit's mapping, and +30 ps of hold.

The last runs of pv_port, pv_wdp and pv_rdp ran one at a time beside
testbench builds and mappings, and each was stopped by the machine's memory
limit in the first pass of detailed routing (the flow's own peak 15.9, 18.2
and 20.4 GB). They gave no figure.

The layouts below ran under the interface split with the earlier hold
budget (a minimum delay of +125 ps on every input and output) and with the
reset ports false-pathed, one after another on a machine that also ran
simulation and CI. Setup
and hold are from ``syn/pnr_report.sh`` on the extracted parasitics. The size
is full, or the layout depths above.

========  =====  =======  ========  ========  =====  ======  ========  ========  =======  =====  =========  ======  ============
unit      try    size     die       core      util   macros  setup SS  TNS SS    hold FF  DRC    run time   peak    last stage
                          (um2)     (um2)                    (ps)      (ps)      (ps)            (min)      (GB)
========  =====  =======  ========  ========  =====  ======  ========  ========  =======  =====  =========  ======  ============
pv_pwr    1      full     1,424     1,272     0.46   0       -1        -1        -12      0      6          2.9     routed
pv_pwr    2      full     1,424     1,272     0.45   0       -20       -83       28       0      7          2.9     routed
pv_pwr    3      full     1,450     1,293     0.44   0       62        0         30       0      6          2.9     routed
pv_bst    1      full     5,025     4,722     0.42   0       144       0         -22      0      13         6.2     routed
pv_bst    2      full     5,025     4,722     0.42   0       -10       -28       45       0      14         6.2     routed
pv_bst    3      full     5,025     4,722     0.47   0       36        0         43       0      14         7.0     routed
pv_bst    4      full     5,220     4,909     0.47   0       23        0         44       0      30         10.0    routed
pv_reg    1      full     3,105     2,870     0.50   0       -53       -9,595    14       0      16         4.6     routed
pv_reg    2      full     3,105     2,870     0.45   0       54        0         29       0      11         4.4     routed
pv_msk    1      full     14,447    13,941    0.43   0       27        0         30              14         13.6    global route
pv_msk    2      full     14,447    13,941    0.43   0       61        0         28       0      35         15.1    routed
pv_phy    3      full     23,514    22,878    0.33   9       -13       -13       22              35         14.0    global route
pv_que    1      16, 12   9,310     8,900     0.48   0       -97       -10,474   5        0      32         11.6    routed
pv_que    2      16, 12   8,634     8,245     0.47   0       17        0         6        0      51         10.3    routed
pv_act    2      full     14,183    13,681    0.43   0       -34       -2,426    14       0      75         14.2    routed
pv_rdp    1      32       22,837    22,173    0.43   8       28        0         23       0      104        20.2    routed
pv_bnk    1      full     15,069    14,533    0.41   0       -258      -311,941                  65         13.6    detailed route
pv_bnk    2      full     16,154    15,634    0.42   0       -70       -15,455   27       0      61         15.9    routed
pv_port   1      full     20,066    19,448    0.44   0       -35       -7,147    37       0      91         19.9    routed
========  =====  =======  ========  ========  =====  ======  ========  ========  =======  =====  =========  ======  ============

The first try of pv_pwr, pv_bst and pv_reg used the 300 ps port latency and
no repair margin, the second their own latency and the margin, and the third
of pv_pwr and pv_bst the clock latency of 150 and 155 ps with the port
latency and the margin. Under those constraints pv_pwr, pv_bst, pv_reg and
pv_msk met their split at both corners with no DRC violation. pv_bst's third try was of its RTL before
the share of ``bst_col_now`` fell from 410 to 300 ps. Its fourth, of the RTL
that holds the column codes in flops, under the 300 ps share and with the
third try's settings, routed with no DRC violation, +23 ps of setup at SS
and +44 ps of hold at FF. A pass with clock latencies of 220 and
210 ps, from an earlier and smaller estimate of the two trees (80 to 90 ps),
missed setup by 8 and 3 ps and is not in the table.

- pv_pwr's first try missed setup by 1 ps, from ``reg_upd_stop`` straight
  through to ``pwr_block_next``. Its second missed by 20 ps on
  ``pwr_rank_block``, and pv_bst's second by 10 ps on ``bst_rank_quiet``.
  Both outputs leave a flop, and their shares were set from synthesis with an
  ideal clock, 100 ps above the flop's own delay, of which the unit's tree
  then took 80 to 90 ps. A small unit on a chip-wide tree is clocked as late
  as its neighbours, so the third try gives the unit's own clock a source
  latency that brings its tree to the port latency, instead of lowering the
  port latency to its tree.
- pv_reg's first try missed setup by 53 ps from ``sch_quiet`` to the
  ``reg_cfg`` flops. Its share leaves that input 160 ps, and the 300 ps
  latency took 170 ps more than its own tree.
- pv_msk's first try is the flow's own figure after global routing, with the
  run time to that stage. Its detailed routing was stopped in its third pass.
  The second try ran the same settings to the end and routed with no
  violation.
- pv_act's layout of 40 minutes and 12.4 GB with +2 ps of setup and +10 ps of
  hold was of its RTL before ``act_fit_now`` was registered (41,796 cells),
  so it is no longer in the table.
- pv_phy's third try, at 30% utilization, is the first to route globally
  without overflow (368,523 um of wire). Its figures are again the flow's
  own after global routing, with the run time to that stage. Detailed routing
  ended its first pass after 27 minutes with 10,643 violations and was
  stopped in its second, at 14.0 GB, so that ``make gls`` could have the
  memory. The results up to global routing are kept, so a later run starts
  at detailed routing.

pv_msk's first detailed routing was converging when it was stopped. Its
passes left 9,116, 741 and, halfway through the third, 647 violations, close
to pv_act's 6,816, 450 and 183 for 27% more wire, and its placement
congestion (0.67 against pv_act's 0.70) and global route were no worse than
pv_act's, so its second try kept the common settings. pv_phy does not fail
for its cell density either, and differs from both on the upper layers. The macro
placer set its nine macros in two rows against the bottom and top edges, 4 um
apart, so that up to 412 macro pins face one channel, and the pin placer then
put 1,040 of the 3,065 ports on the edge behind the rows, where their nets can
cross only on M5 and M7. Placement ended at a congestion of 1.14, global
routing needed 20 extra iterations for overflow along the inner edges of the
rows, 749 gcells on M4 to M7 carried route guides for 80% or more of their
tracks (none in pv_act), and the first detailed pass left 218 violations on M5
to M7 against 16 in pv_act. We reran macro placement, pin placement, global
placement without timing and global routing of pv_phy's floorplan with other
settings. With a 4 um halo and the ports three tracks apart and off the edge
behind each row, global routing needed one extra iteration instead of 28 at
the current settings, and the loaded gcells on M4 to M7 fell from 677 to 159,
for 16% more wire. The worst port path, timed at SS on the placement with a
300 ps ideal tree and no repair, lost 64 ps (+78 to +14 ps). Spacing the ports
alone still needed 15 iterations, and with a placement density of 0.40 alone
overflow remained after 30. pv_phy's layout from the reference pin (first
table of this section) takes these settings (``PNR_MACRO_HALO_pv_phy`` and
``PNR_PIN_ARGS_pv_phy``), and the excluded spans must move with the rows if
its floorplan changes.

pv_que passes each write entry's word flags from pv_wdp (``wdp_word_part``,
``wdp_word_full`` and ``wdp_word_any``) straight through to its view for
pv_sch. The shares leave 240 ps in the unit to ``que_wq_ready`` and
``que_wq_rmw``, 80 ps to ``que_wq_rmw_mask`` and 40 ps to ``que_wq_mask``.
Its first layout at 16 and 12 entries routed with no DRC violation and +5 ps
of hold at FF, but missed setup at SS on these paths alone (-89, -97, -89 and
-38 ps, TNS -10,474 ps). The pin placer had put the flags and outputs
of an entry on two edges, and the area mapping builds the
8-word reduction from slow AND4, AND5, OR4 and OR5 cells. We reran
floorplan, pin placement and placement of pv_que with other settings and
timed each placement with ``syn/place_sta.tcl`` as above. The worst slack
(ps) of each through path was:

=====================================  =====  =====  ========  =====  =======
settings                               ready  rmw    rmw_mask  mask   TNS
=====================================  =====  =====  ========  =====  =======
current                                -126   -123   -108      -64    -14,214
pins of an entry together              -63    -55    -79       -77    -12,713
speed mapping                          -96    -80    -85       -71    -10,405
both                                   -26    -12    -51       -42    -7,267
both, no buffers on the through ports  +36    +82    +23       +17    -61
=====================================  =====  =====  ========  =====  =======

The row with the pins together alone left ``que_wq_mask`` out of the groups.
In the last row every entry's 34 pins sit in one group on the edge
(``syn/pv_que_pins.tcl``, through ``IO_CONSTRAINTS``), in the order of their
words, and the flow maps pv_que with its speed script (``ABC_AREA=0``), which
also gave 7% less cell area. The rest of the TNS is on flop outputs such as
``que_rq_valid`` (-22 ps at worst), which failed by as much at the current
settings and met after routing. Both settings go into its next layout
(``PNR_IO_CONSTRAINTS_pv_que`` and ``PNR_ABC_SPEED_pv_que``). They do not
close the paths to ``que_wq_rmw_mask`` and ``que_wq_mask``, whose input and
output port buffers alone take about 60 ps.

The flow buffers every port of a unit laid out on its own, but on the chip
these ports meet pv_wdp and pv_sch within the 250 ps wire share, so the
buffers at both ends are not part of the split. The layout of pv_que
therefore leaves its 504 through ports unbuffered. A hook before global
placement marks their nets dont-touch, so that port buffering skips them,
and a hook after it clears the mark again for later repair
(``PNR_PRE_PLACE_pv_que`` and ``PNR_POST_PLACE_pv_que``). With all three
settings every through path meets at placement, and the TNS left is on the
flop outputs above. Note that ``syn/unit.sdc`` gives no driving cell or load,
so these ports are timed with an ideal driver and no load. With every port
of the unit unbuffered the paths had +53, +83, +22 and +17 ps.

The second layout of pv_que took all three settings and routed with no DRC
violation, +17 ps of setup at SS and +6 ps of hold at FF. Its worst setup
paths are now the through paths to ``que_wq_mask``, and its worst internal
path, from ``sch_col_valid`` to the write queue's ready flops, has +30 ps.

pv_rdp at 32 read-buffer lines routed with no DRC violation, +28 ps of setup
and +23 ps of hold, at 20.2 GB. pv_act, on its RTL with the registered
``act_fit_now``, routed with no DRC violation and +14 ps of hold, but missed
setup at SS by 34 ps from ``sch_cmd_addr`` into the ``act_fit_now`` and
``act_fit_ahead`` flops. Its outputs meet with about 105 ps.

pv_bnk's first try at 34% missed setup at SS after global routing by
258 ps (TNS -311,941 ps, the flow's own figure), on the paths from
``sch_cmd_addr`` into the PRE timers (``pre_t_q``). Its receiver share of the
bundle leaves it 1,000 ps, it used 999 ps at synthesis, and the port buffers
and wires of the layout take more. Timing repair after clock tree synthesis
ran for 19 minutes and ended at -179 ps. Detailed routing was stopped in its
first pass (5,074 violations at 80%) to give the machine to ``make gls``, so
it has no DRC count and no figure from ``syn/pnr_report.sh``. A second try
needs a larger receiver share for pv_bnk, which the faster bundle stage of
pv_sch may give.

pv_port's first try routed with no DRC violation and +37 ps of hold at FF,
but missed setup at SS by 35 ps (TNS -7,147 ps) from ``rdp_lrd_ready`` into
the read-buffer data flops of pv_port_rd. The grant from pv_rdp passes about
17 cells of control logic before a buffer tree of fanout 35 and the data
select, so the grant must come last in that select before a second try.

pv_bnk now compares the column load with the PRE timer of every bank instead
of selecting the timer of the command's bank first, and it takes the burst
key of a write from one-hot counts of the two halves of the mask. It maps to
42,187 cells against 38,828 and keeps 201 ps from ``sch_cmd_*`` at SS
(``make -C syn unit-pv_bnk``). Its second try, on this RTL at 34% and with
the common settings, routed with no DRC violation and +27 ps of hold at FF,
but missed setup at SS by 70 ps (TNS -15,455 ps, 892 endpoints). The worst
paths now run from ``sch_pre_row`` into the latched rows of the 64 banks
(``bnk_lat_row``), a 2:1 select behind the port buffers whose share leaves
pv_bnk 290 ps, and the bundle inputs keep -31 ps (``sch_cmd_addr``) and
-21 ps (``sch_cmd_valid``) into the open masks. Registering ``sch_pre_row`` with
the PRE's bank before the write to the latches would take it off the share,
at the cost of one cycle before pv_sch sees the latched row.

pv_port, pv_rdp and pv_wdp have not been laid out to the end under the
current split, pv_sch at 8 and 6 entries only to detailed routing on an
earlier RTL, and pv_que, pv_rdp and pv_sch have not been placed at full
size (see ``known_issues.rst``, Missed targets). A survey of the flat
mappings at SS found no path from an input port to an output port in
pv_wdp, pv_bnk, pv_port and pv_act. pv_rdp has four, from ``port_lrd_valid`` to ``rdp_lrd_ready``, with
+183 ps at synthesis. pv_sch at 8 and 6 entries had 129, 110 of them
negative at synthesis, the worst -660 ps from ``bnk_lat_valid`` through
about 41 cell levels to ``sch_cmd_addr``. Mapped flat on the current RTL
(``make -C syn unit-pv_sch PNR_DEPTHS=1``, 58,462 cells, 6,523 um2) 96
paths to its outputs still miss their share, by up to 196 ps (TNS -5,868
ps), the worst from ``bnk_pre_now`` to ``sch_act_valid``.
Its layout cannot meet the split before these paths change.

``make gls NETLIST=<file>`` runs two checks on a mapped netlist of pv_top,
normally the flow's ``1_2_yosys.v``, with our models of the two register-file
macros in ``dv/gls``. Both runs are zero-delay and check no timing. Each leaves
a log in ``build/results`` that ends in PASS or FAIL, and a missing netlist or
cell library fails both. Every step also writes its wall time, processor time
and peak memory to a ``.time`` file in ``build/gls``.

The check from unknown values runs in Icarus on the netlist as it is, with the
ASAP7 cell models in ``FLOW_HOME``, and every flop and macro word starts at X.
It holds both resets for eight cycles with every input known, then reads the
ID register, starts the init sequence and answers ``dfi_init_start``. From
four cycles after the release it requires for 600 cycles that every AXI valid
and ready, ``apb_pready``, ``apb_pslverr``, ``pwr_sr_ack``, ``irq`` and every
DFI output but ``dfi_wrdata`` are 0 or 1. No AXI traffic is driven, and
``axi_rdata``, ``dfi_wrdata``, ``apb_prdata`` and the ID, response, RLAST and
RUSER outputs are not checked.

The second check is the smoke test of the top-level bench with the netlist in
place of the RTL: random reads and writes from all four ports, with every word
checked by the scoreboard. The bench does not compile in Icarus, so it runs in
Verilator, which cannot take a million cell instances in reasonable time or
memory. ``make gls-flat`` therefore rewrites the netlist first, with
``dv/gls/pv_gls_flat.tcl``:

- Every logic cell is built from the function in its Liberty file (the RVT SS
  files that the flow maps with), and ABC maps each cell on its own to the
  fewest simple gates. A cell changes its form, never its function, and the
  netlist keeps every cell and net.
- The flops are the flow's ``dff.v`` and ``dv/gls/pv_gls_flops.v``. The
  sequential Liberty file does not load in Yosys, and Verilator evaluates the
  library flops' UDP tables so that a flop sees the new state of the flop
  ahead of it on the same edge (the register file then read the ID as zero).
- Each module of the netlist is read on its own, its cells are flattened into
  gates and flops, and it is written back. The modules keep their instances of
  each other, and the macros remain black boxes for our models. Yosys took
  8.8 GB to read the netlist of pv_top whole.

pv_top's netlist keeps most units as modules named after their instance
(``pv_bnk$pv_top.u_bnk``). pv_bnk and pv_bst get their RTL names back, so that
``pv_bnk_chk`` and ``pv_bst_chk`` bind to them, because these two connect to
the unit's ports only. ``pv_bst_beat_chk`` would bind to pv_phy, which the
netlist does not keep. Every other bound checker reads signals inside its unit,
and ``pv_top_checker`` reads nets of pv_top that the netlist splits into
single bits, so they are left out. ``PV_GLS`` removes the bench's one read of
a DUT signal, so the bench never applies a timing update.

``GLS_UNIT=<unit>`` takes the netlist of one unit instead. The X check then
uses the harness ``dv/gls/pv_gls_xcheck_<unit>.sv`` (only pv_reg has one), and
the smoke test replaces that unit's RTL by the netlist and keeps the RTL of
the others, built with ``PV_ASAP7_MACROS`` so that the macro models run there
too. Every bound checker but the unit's own runs, and so does
``pv_top_checker``.

We chose the form on the netlist of pv_bnk (38,828 cells, from ``make -C syn
unit-pv_bnk``), built by hand with the bench's Verilator options and two jobs
under a small top, not by a make target. The machine was shared and loaded,
so the times are rough. The flattening by Yosys is not in the build times.

========================================  ===========  ==============  ===========  ===========
form of the pv_bnk netlist                build        processor time  peak memory  Yosys
========================================  ===========  ==============  ===========  ===========
cell models and netlist (the old form)    118 s        156 s           1.34 GB      none
the same with ``-fno-inline``             149 s        189 s           0.98 GB      none
Liberty gates, flattened                  96 s         128 s           0.93 GB      12 s
the same without the cell pin names       110 s        123 s           0.59 GB      10 s
each cell mapped to the fewest gates      62 s         87 s            0.46 GB      18 s
========================================  ===========  ==============  ===========  ===========

The last row is the form of ``make gls``. Verilator's own memory grew exactly
with the netlist: four copies of the flattened pv_bnk took 2.34 GB to verilate
against 0.59 GB for one. pv_top maps to 26 times the gates of pv_bnk, which
gives about 19 GB for the old form and about 10 GB for the form of
``make gls``. The old form's two builds of pv_top were stopped after 52 and
116 minutes of processor time, still elaborating at up to 9.2 GB.

The runs below are from the shared machine, the Verilator builds of pv_reg
with two jobs and of pv_top with four. The times are those of the ``.time``
files of ``make gls``, except the third and fourth rows, which were run before
it wrote them, and the compile of pv_top, which was timed by hand. The
verilation time of pv_top is read from Verilator's process time, as its
``.time`` file also holds the first minutes of the stopped compile.

==============================================  ======  ============================================================  ================
run                                             result  wall time                                                     peak memory
==============================================  ======  ============================================================  ================
X check, pv_reg netlist (8,396 cells)           pass    1 s compile, 2 s run                                          135 MB
smoke, pv_reg netlist with the RTL of the rest  pass    7 s rewrite, 72 s to verilate, 148 s to compile, 1 s run      0.6, 1.3 GB
X check, pv_top RTL with the macro models       pass    16 min compile, 58 s run                                      580 MB
X check, 16 copies of the pv_reg netlist        pass    33 s compile, 253 s run                                       1.6 GB
X check, pv_top netlist (1,002,649 cells)       pass    92 s compile, 7 min run                                       11.4 GB, 4.2 GB
smoke, pv_top netlist                           pass    92 s rewrite, 13 min to verilate, 11 min to compile, 3 s run  0.6, 9.1, 3.2 GB
==============================================  ======  ============================================================  ================

In the fourth row, compile memory and simulation time grew linearly with the
copies, by about 12 KB of compile memory, 5 KB of simulation memory and 1 ms
of processor time for the 600 cycles per cell. For the million cells of pv_top
this gives about 12 GB and 2 minutes to compile and about 5 GB and 17 minutes
of processor time to run, if the netlist is as quiet as pv_reg's. The third
row checked the pv_top harness itself and is not part of ``make gls``.

We proved with Yosys, by hand and not by a make target, that each of the 169
RVT logic cells has the same function in its Liberty file, after ABC and in
its Verilog model (SAT on a miter per cell). Also by hand, Icarus ran the
pv_bnk netlist in both forms side by side for 20,000 cycles of random inputs,
with a reset every 2,000 cycles, and every output bit agreed in every cycle.
The smoke test of pv_reg passed in the old form and passes in the new one.

On the netlist of pv_top from tree 1edf78d (1,002,649 cells, ``make -C syn
synth-top``), ``make gls-flat`` wrote 1.39 million gates and 104,233 flops in
88 modules. Both checks pass on it, with no layout beside them. The X check
found no unknown control output in 614 cycles after reset, and the smoke test
moved 37 reads and 27 writes with 4,333 bytes checked, the same figures as with
the pv_reg netlist among the RTL. ``pv_bnk_chk`` and ``pv_bst_chk`` ran in it.

The first run of ``make gls`` (four jobs) verilated the bench at 9.1 GB, but
Verilator with ``--build`` kept that memory through the C++ compile, so the
run was stopped at the start of the compile, which we finished by hand. ``make
gls`` now verilates and compiles in two steps. With three jobs it then passed
end to end on the same netlist and on the netlist of the RTL before the last changes of pv_bnk, pv_bst, pv_sch and pv_wdp
(1,028,661 cells, ``make -C syn synth-top``), the second beside a CI run, a
coverage run and the proofs but no layout:

============================  ======================  ===========
step, 1,028,661 cells         wall time               peak memory
============================  ======================  ===========
rewrite (``make gls-flat``)   83 s                    0.7 GB
X check compile               84 s                    11.7 GB
X check run                   300 s                   4.3 GB
smoke verilation              677 s                   9.4 GB
smoke compile                 746 s (2,073 s of CPU)  3.4 GB
smoke run                     2 s                     0.05 GB
============================  ======================  ===========

The smoke test moved the same 37 reads and 27 writes with 4,333 bytes checked,
and the X check found no unknown control output in 614 cycles after reset.

Clocks and resets
-----------------

clk (400 MHz) runs the core, the AXI ports and the DFI. The device clock is
1,600 MHz, four phases a cycle. pclk runs the APB front end only. Both resets
are active low, asserted asynchronously and released through ``pv_rst_sync``.

The APB front end passes each access to the register file through a request
and acknowledge crossing built from ``pv_sync``. Each side of pv_reg is reset
by its own reset only, and the other side's reset reaches its running logic
through plain synchronizers, so no flop that the pclk state machine or the
register write enables read changes between edges of its own clock.

- Either reset clears the request flop on pclk at once. The clk side therefore
  never takes a request from before a reset.
- The core reset reaches the pclk state machine through ``pv_rst_sync``, which
  stretches a short reset, and then ``pv_sync``. The state machine answers
  with PSLVERR two to three pclk cycles after ``rst_n`` falls, and accepts
  accesses again four pclk cycles after the core's own reset synchronizer
  releases.
- A link level runs from pclk to clk and back. An APB reset clears it, and the
  front end raises no request until it has seen the echo fall and rise again.
  By then the clk side holds no acknowledge and no older request, whatever the
  clock ratio. The clk side takes a request only while it sees the link, so an
  access is taken once or not at all.
- The address, data and strobes of a request load only with the request and
  hold until the next one. An APB reset returns the state machine to idle
  while the clk side can still take the request in its synchronizer, and the
  link keeps the next load back until that side has let the request go.
- The read data and error of the response have no reset. They keep their value
  through a core reset, because the pclk side can still take them in the two
  cycles before it sees that reset.

``pv_reg_chk`` asserts that the inputs of the state machine and of the write
enables change only at an edge of their own clock, that an access takes the
payload its request was raised with, and that each request makes at most one
register access.

``pwr_sr_req`` enters through ``pv_sync``. Every other input is synchronous to
its own clock.

Ordering models
---------------

Two Murphi models in ``model/`` check the ordering rules before and alongside
the queue RTL. ``make model`` installs rumur when it is missing, compiles each
model with ``-O2 -mcx16`` and runs it on two threads with a limit of five
minutes of processor time per thread, so that a loaded machine does not fail a
model.
Both models run even when the first fails. Neither model is part of CI.

- ``pv_order.m`` treats the units as message handlers at one line of two words,
  two ports, two read and two write entries, two buffer slots and at most two
  reads and two writes a run. It covers merging, forwarding through the copy
  FIFO, WAR, RMW fills, poison merging, scrubs, PHY errors on fills and
  coalescing. A scrub word that an uncorrectable or lost re-read leaves empty
  is not read again, and a fill frees an entry left with no valid byte and no
  scrub word. Any message that a state does not expect is an error. It leaves
  out timing, PHY errors on normal reads, the predictor's training, QoS and
  the response order. A run at three reads and three writes passed 69 million
  states before the limit cut it, so the model stays at two.
- ``pv_insert.m`` follows the pv_msk and pv_que insertion pipeline cycle by
  cycle with all its tables, and only the stalls and bypasses stated here. A
  read keeps its demand and predicted words apart. A join adds the new read's
  demand words to the entry's demand mask, a word the entry only predicted
  included, and its predicted words to the predicted mask. The column pick
  chooses freely whether the predicted words are open, and those that are not
  leave the slot.

  The pick reads only registered state, as pv_sch does. The entry that a read
  or write in the entry-write stage targets is out of that cycle's pick,
  whether or not the join or merge then happens. An entry whose mask, or for a
  write whose kind, differs from the one its readiness was registered with is
  out until the readiness catches up. An entry that was out of the previous
  pick takes no join or merge, and neither does one joined or merged in either
  of the two cycles before. The read then takes an entry of its own and the
  write waits in its stage. A new read entry takes no join in the cycle after
  it is written, and a new write entry no merge in the two cycles after. A new
  read entry has its readiness from the lookup and is in the pick from the
  cycle after it is written. A read whose join target was picked in its CAM
  cycle also takes its own entry.

  The model checks that every demand word is delivered, that every delivered
  word is correct, that no acknowledged write is lost and that every column
  command carries the mask (and for a write, the kind) that its entry has in
  the cycle of the pick. It also checks that joins and merges never keep an
  entry out of more than two picks in a row. A compare miss after an RMW fill
  is not counted, and the first compare miss of a new write entry is. With two
  reads a run, no read meets a join target that rests, so for reads the model
  exercises the rest rule only where it clears the out bit. A copy of the
  model without the rest rule for reads fails the run check. At three reads a
  run, a read does meet a resting target, and the run passed 2.8 million
  states with no error before the limit cut it.

  It leaves out poison, scrubs, PHY errors, port arbitration, bank state
  (readiness is modelled as the mask and kind it was computed from), sectors
  and the predictor's training. It also leaves out the pick register, because
  a column command issues in the cycle of its pick. A write whose entry has
  been picked therefore opens a new entry at once, where pv_que first waits a
  cycle. To keep the run inside the limit, only a new read of word 0 at
  port 0 can carry a predicted word (word 1), so a replayed read and a read of
  port 1 carry none.

================  ===========  ==========  ======
model             states       time        result
================  ===========  ==========  ======
pv_order          3,032,917    76 s        pass
pv_insert         482,906      107 s       pass
================  ===========  ==========  ======

Times are wall-clock times for two threads, from one ``make model`` run on a
machine that was also running other builds, on the current tree. ``make
model`` limits each model to five minutes of processor time per thread,
which both stayed within.

``pv_insert`` fits the limit for two reasons, and neither leaves out a
behaviour. The predictor's choice is folded into the read offer and the
predicted-words-open choice into the column pick, which cuts the rule
instances that are evaluated in every state from 5,040 to 1,800. The fields
that no rule reads are undefined, so states that differ only there are merged:
a slot's expected data outside its delivered mask (including a predicted word
that its column command drops) and the byte enables of an RMW fill, which only
the weakened fill rule reads. Before the predicted words were added,
``pv_insert`` passed 233,721 states in 39 s.

Every rule was also run in a weakened form (a copy without the repeated
lookup, a merge into a picked entry, a fill over valid bytes, poison that
follows the newest write, a scrub dropped on a PHY error, a join into a picked
entry, and more), and each weakened form fails. The constants that select them
are false in the committed models. We ran every weakened form of the current
``pv_insert`` on one thread, three at a time on a loaded machine, with these
results.

=======================  ======================================  =========  ======  ====================================
constant                 weakened rule                           states     time    first error
=======================  ======================================  =========  ======  ====================================
``WEAK_NO_HOLD``         pick ignores the out bit                61,924     10 s    read burst mask differs from entry
``WEAK_JOIN_PICKED``     join into a picked entry                61,924     9 s     read burst mask differs from entry
``WEAK_NO_COMPARE``      pick ignores the readiness compare      133,857    34 s    read burst mask differs from entry
``WEAK_NO_REST``         join or merge into a resting entry      142,283    28 s    entry out of three picks in a row
``WEAK_MERGE_PICKED``    merge into an entry whose WR is picked  107,231    24 s    write burst mask or kind differs
``WEAK_COPY_NO_LOOKUP``  copy keeps its first lookup             210,593    76 s    stale or foreign read data
``WEAK_FILL_EARLY``      fill enables taken before the merge     327,859    131 s   stale or foreign read data
``WEAK_WAR_SAME_CYCLE``  WAR misses a read written in its cycle  237,124    82 s    stale or foreign read data
``WEAK_NO_CAM_BYPASS``   CAM misses the entry-write stage        10,885     1 s     two open entries of one line
``WEAK_JOIN_ONE_MASK``   join leaves a demanded word predicted   164,560    50 s    demand word dropped with prediction
=======================  ======================================  =========  ======  ====================================

The pipeline model found two rules that the plan lacked, and both are now part
of the design:

- The write-queue CAM of either insertion path also matches the entry that
  the write path allocates in the same cycle, and a request that waits in its
  entry-write stage repeats its lookup every cycle. Without this, two writes
  to one line in consecutive cycles open two entries, and a read that looks up
  in the cycle of an allocation misses the write it is ordered after.
- A read that has to wait at its port for an RMW fill takes the younger reads
  of its port that are already in the pipeline back with it. The port replays
  them oldest first and offers no new read meanwhile, which keeps reads in AR
  order.

The models also fixed two details. A WAR hold covers every read that was
unissued when the entry was allocated or when any later merge landed, because
a merge carries data newer than every read already inserted. A join widens the
read entry only by words that the slot does not already hold, so that no word
is written into a slot twice.

Unit interfaces
---------------

Every signal between units is named after the unit that drives it. A valid and
ready pair transfers in the cycle both are high, and the sender holds its
payload stable while valid is high and ready is low. Every output listed here
is a flop output unless the row says it is combinational. Widths come from the
include files in ``rtl/include``. A per-port bus carries port ``p`` in slice
``p``, and a per-entry bus carries entry ``e`` in slice ``e``.

Read lines, pv_port to pv_msk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================  =========  ==================================================
signal                    width      meaning
========================  =========  ==================================================
port_ar_valid             1 a port   a line read request is offered
port_ar_line              29         line address (byte address bits 34 to 6)
port_ar_mask              8          demand words, never zero
port_ar_sig               16         requester signature from ARUSER
port_ar_qos               4          max(ARQOS, the port's priority register)
port_ar_tag               6          response tag, unique among the port's open lines
msk_ar_ready              1 a port   combinational grant of the 4:1 arbiter
========================  =========  ==================================================

The port owns its tags. A tag is allocated when the line request is made and
freed when the port has sent the line's last R beat.

Write lines, pv_port to pv_que
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================  =========  ==================================================
port_aw_valid             1 a port   a staged write line is offered
port_aw_line              29         line address
port_aw_strb              64         byte enables, WSTRB filtered by the AWUSER word mask, never zero
port_aw_data              512        line data, byte b in bits 8b+7 to 8b
port_aw_poison            1          AWUSER poison
port_aw_qos               4          max(AWQOS, the port's priority register)
que_aw_ready              1 a port   the write input of pv_que takes the line
que_aw_done               1 a port   pulse, one per line of that port, in acceptance
                                     order, in the cycle after the line is merged or
                                     allocated
========================  =========  ==================================================

The port sends B once every line of the burst has its que_aw_done. A line with
no byte enabled is not offered.

Read insertion report, pv_que to the ports and pv_rdp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================  =========  ==================================================
que_rins_valid            1          pulse, one per inserted read line
que_rins_port, _tag       2, 6       who asked
que_rins_slot             7          read-buffer slot that will hold the line
que_rins_new              1          1: a new slot, equal to rdp_free_slot this cycle;
                                     0: the read joined the slot of a coalesced entry
que_rins_mask             8          the slot's delivered mask after this insertion:
                                     demand, surviving predicted words and, on a join,
                                     what the slot already had
que_rins_dram             8          the words of the slot that DRAM will bring, the
                                     delivered mask less the forwarded words. For a
                                     join, the entry's DRAM words after the join.
========================  =========  ==================================================

pv_que asserts que_rins_new only while rdp_free_valid is high and inserts for a
port only while its rdp_port_room bit is high. Every report adds one reference
of port ``que_rins_port`` to the slot. A fully forwarded read is reported like
any other and makes no DRAM access.

pv_que keeps the demand and predicted words of a read apart. In the forwarding
check a predicted word that the line's write entry covers in part is dropped,
so a prediction never makes a read wait, and one that it covers fully is
forwarded with the demand words. When every demand word is forwarded, the
predicted words that would need DRAM are dropped as well, and the read makes no
DRAM access. A join adds the joining read's demand words to the entry's demand
mask and its predicted words to the predicted mask, less the words that the
slot already has. A word that the entry only predicted and the joining read
demands moves to the demand mask, because pv_sch may drop predicted words.

=========================  ========  =========================================================
rdp_free_valid             1         a slot is free
rdp_free_slot              7         the slot the next new insertion takes
rdp_port_room              4         the port holds fewer than 32 slots, counting this cycle's insertion
rdp_cfifo_ready            1         a copy requested in this cycle will find room in the copy FIFO
=========================  ========  =========================================================

Line delivery, pv_rdp and the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
rdp_slot_done              128       slot holds every word of its delivered mask. Set on the
                                     edge that writes the last word, cleared on the edge that
                                     allocates the slot.
rdp_cpl_valid              2         per channel, pulse: a slot completed with one DRAM burst
                                     that carried all of its words, in T+3 of that burst, or
                                     (channel 0 only) with one copy, in the cycle of its write
rdp_cpl_slot, _data        2x7,      per channel, the slot and its line. Words outside the
                           2x512     delivered mask are undefined.
rdp_cpl_err                2x8       per word: uncorrectable, poisoned or lost to a PHY error
rdp_cpl_mask               2x8       the slot's delivered mask
port_lrd_valid/_slot       1, 7      a port asks to read a done slot
rdp_lrd_ready              1         combinational grant, one port a cycle
rdp_lrd_valid              1         data of the granted read, exactly one cycle after the grant
rdp_lrd_data/_err/_mask              shared by the four ports, as for rdp_cpl
port_rel_valid/_slot       1, 7      the port drops one reference to a slot
=========================  ========  =========================================================

Channel 0 is the write channel and channel 1 the hold channel of the return
pipeline, as described under "Return pipeline". pv_port has four completion
inputs, and pv_top ties the two that pv_rdp does not drive to zero.

A port takes a line either from a rdp_cpl channel, when the completing slot is
the one its next line waits on, or through port_lrd. It releases its reference
once it holds the data and the slot is done, in the order it took the lines. A
slot is free again when every reference is released.

A port sends one R beat a cycle whatever the IDs of its lines:

- Each ID of the response table keeps its head line and the line behind it in
  flops, and the tag table links the rest. A pick moves the second line to the
  head on the pick edge, so one ID can be picked in consecutive cycles.
- In the cycle after a pick, the line behind the new head is read from the tag
  table with its slot and done bit. It becomes the second line, or the head
  when the ID is picked again in that cycle.
- A new port_lrd read is asked for in the cycle the previous one is granted,
  so lines read back from the buffer also leave at one a cycle.
- The port's line buffer holds three lines, enough for the three cycles from
  the pick of a line read back to its first beat. A line taken from rdp_cpl
  enters it in the pick cycle, but never ahead of a port_lrd read in flight.

The insertion report also carries que_rins_dram, the words of the slot that
DRAM will bring after that insertion. When the slot's burst is written, every
word of que_rins_dram that the burst does not carry leaves the delivered mask.
These are predicted words that the scheduler dropped because their sectors were
not open, so the slot completes without them, and rdp_cpl_mask and
rdp_lrd_mask show only the delivered words. A demand word is never dropped.
A slot with que_rins_dram zero completes as before.

rdp_cpl_err and rdp_lrd_err mark every bad word of the slot, whichever read
demanded it, because coalesced reads share the slot and only the port knows
each response's own demand mask. The port forms RUSER and RRESP from them as
the interface specification gives under Responses.

Write buffer, pv_que and pv_wdp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
que_wm_valid               1         merge a line into entry que_wm_entry in this cycle
que_wm_alloc               1         the entry is new, clear its byte-valid and poison bits first
que_wm_strb/_data          64, 512   bytes to write
que_wm_poison              1         the write carries AWUSER poison
que_cpy_valid              1         copy words que_cpy_mask of entry que_cpy_entry into slot
                                     que_cpy_slot. Never asserted in the cycle after a
                                     sch_col WR, when the drain owns the read port.
wdp_word_full              384       per entry and word: all eight bytes valid
wdp_word_part              384       per entry and word: some but not all bytes valid
wdp_word_any               384       per entry and word: some byte valid
wdp_fill_done              1         pulse: the RMW fill of entry wdp_fill_done_entry is written
wdp_wr_stall               1         pv_que must not merge in this cycle, so that a waiting fill
                                     can take the write port
wdp_cpy_valid ...          .         the copy, one cycle after que_cpy_valid, to the copy FIFO
                                     of pv_rdp: slot, mask, data and per-word poison
=========================  ========  =========================================================

The three word flags are flops, written in every cycle with the reductions
of the next byte-valid bits, so they always equal the reductions of the
byte-valid bits of their cycle (``a_word_full``, ``a_word_part`` and
``a_word_any`` in pv_wdp_chk).

A merge is written in its own cycle and is seen by a copy or a drain read from
the next cycle on. A clean write of all eight bytes of a word clears its poison
bit, and every other merge ORs its poison in. A fill writes only bytes that are
still invalid and poisons a word only if it supplies at least one of its bytes.

RMW fill and scrub, pv_rdp to pv_wdp and pv_que
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
rdp_fill_valid             1         decoded data of an RMW or scrub read for entry
                                     rdp_fill_entry. Every rdp_fill signal is combinational
                                     from the word assembly of pv_rdp.
rdp_fill_mask              8         words read
rdp_fill_data              512       corrected data
rdp_fill_ue                8         per word: uncorrectable or poisoned
rdp_fill_phyerr            1         the burst was lost, the data is not valid
rdp_scrub_valid            1         pulse: ask for a scrub of rdp_scrub_mask in rdp_scrub_line
que_scrub_drop             1         pulse: a scrub found the write queue full and was dropped
=========================  ========  =========================================================

pv_rdp raises a scrub request for every corrected error of an error-free RD
burst, and pv_que applies ``CTRL.SCRUB_EN``. A scrub enters the write
insertion stages ahead of the port writes, through a one-entry register, and
uses the same lookup and bypass, so the one-open-entry-per-line rule holds for
it too. It either joins the open entry of its line or takes a free entry with
no valid bytes and no que_wm merge. Either way the entry records the scrub
words, and que_wq_rmw_mask holds the partial words plus the scrub words that
are not yet full. Because a scrub allocates without a merge, pv_wdp clears an
entry's byte-valid bits at its WR column command and its poison bits a cycle
later.

A word with no valid byte takes no fill data that is uncorrectable or lost, so
a scrub word whose re-read fails stays empty and is never written. pv_que
takes rdp_fill_mask, rdp_fill_ue and rdp_fill_phyerr as well and drops such
words from the entry's scrub words, so they are not read again. A scrub word
that joined the entry after its read went out was not read, so it stays, also
when the read was lost. A fill that leaves its entry with no valid byte and no
scrub word frees it without a write. A lost fill completes every partial word
of the entry poisoned, also one merged after its RMW read was picked, so the
entry drains with full words only.

Queue view, pv_que to pv_sch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per read-queue entry: que_rq_valid (holds an unissued read), que_rq_out (out
of this cycle's pick), que_rq_capped (age cap reached), que_rq_both (eligible
in both modes), bank (``{rank, bg, ba}``), row, col, mask (demand words from
DRAM, never empty), pred (predicted words from DRAM, apart from mask), slot
and qos.

Per write-queue entry: que_wq_valid (holds a write not yet issued),
que_wq_out (out of this cycle's pick), que_wq_ready (the write may be
issued), que_wq_rmw (an RMW or scrub read of que_wq_rmw_mask is wanted,
eligible in both modes), que_wq_capped, que_wq_alloc (pulse in the first
cycle the entry is valid), bank, row, col, mask (every word with a valid
byte) and qos. que_wq_count counts valid write entries and que_rank_pend flags
ranks with any queued request. The fields of an entry are defined only while
its valid bit is set.

Every field of the view is formed from flops, and none waits on a decision
of the insertion stages. An entry therefore shows a write, a join or a merge
from the cycle after it. The fields that gate a candidate of the pick come
from registers written with next values, so that little logic follows them:

- The out bits are one-hot registers of the insertion stages, ANDed with the
  rest bits of the entries.
- que_wq_rmw_room is registered from the next RMW count, and que_wq_capped
  from the next age cap and valid bit.
- que_wq_ready, que_wq_rmw and the two write masks combine the word flags of
  pv_wdp with entry terms that are registered from the next entry state: the
  valid bit without an RMW read in flight, the WAR hold, the RMW room, the
  scrub words and whether the entry has any. The word flags are the last
  gates. Each mask bit has gates of its own, and que_wq_ready and
  que_wq_rmw reduce the word flags again beside the masks.

pv_que_chk recomputes each of these fields from the entry flops and the word
flags of the cycle and asserts that the registered form equals it
(``a_view_*``). A new read entry is driven on the new-entry port in the cycle
it is written:

=========================  ========  =========================================================
que_rq_new                 1         a read entry is written at the end of this cycle, the
                                     decision of the entry-write stage (combinational)
que_rq_new_entry           6         the entry, which is free in this cycle's view
que_rq_new_bank, _row      6, 16     bank ``{rank, bg, ba}`` and row of its line
que_rq_new_mask, _pred     8, 8      demand and predicted words from DRAM
que_rq_new_qos             4         QoS
=========================  ========  =========================================================

pv_sch uses the port only for registers: the readiness, the bank copy, the
class, the age order and the bank status lookup. The entry is therefore in
the pick of the next cycle, the first in which the view shows it, which keeps
the idle row-hit read within six cycles. The mode logic counts a new read
entry as a waiting read already in the cycle it is written, so that pv_sch
does not take that cycle for one without reads. Write entries have no such
port. A new write entry is looked up and classified in its first valid cycle,
by its que_wq_alloc pulse, and reaches the pick in its second.

A join or a merge changes its entry at the end of the cycle. The pick of that
cycle must not take the entry, because its command would issue in the next
cycle without the new words, and neither must the pick of the next cycle,
which is made from the readiness of the old contents. The out bits cover the
first. que_rq_out marks the join candidate of the read in the entry-write
stage, from a one-hot copy of its CAM entry that is registered only for a
candidate, and is set whether or not the read then joins. que_wq_out marks
the entry that the write in the entry-write stage targets, found by its
registered lookup or as the entry the previous write took. Its one-hot
register is written from the next values of the stage registers. pv_que
joins or merges only into an entry whose out bit is set in that cycle.

pv_sch covers the next cycle with its readiness compare. An entry enters the
candidate sets of the pick only while it is valid in the view, its out bit
is low, and its kind and mask equal those its readiness registered
(``cand_live``). All three terms come from flops.

An entry rests after it has been out, so that a stream of joins or merges
cannot hold it out of every pick. A resting entry has no out bit and takes
no join or merge:

- A read entry rests in the cycle after it was out and two cycles after a
  join, also when the join left its mask unchanged. A read whose join
  candidate rests takes an entry of its own, as when the candidate is held in
  the column pick register.
- A write entry rests in the cycle after it was out, two cycles after a
  merge, and in the first two cycles after its allocation, because it reaches
  the pick only in its second cycle. A write whose entry rests waits in the
  entry-write stage.
- A read of the line of the read entry written in the previous cycle never
  joins, because that entry is new to the pick and a join would keep it out
  of its first one. The read takes an entry of its own.

Joins and merges thus keep an entry out of at most two picks in a row.
que_wq_ready and que_wq_rmw do not drop while a write waits to merge, because
the out bit and the readiness compare already keep the entry out of every
pick that a merge would make stale. The entry-write stage neither fills nor
frees entries. A fill completes or frees only an entry whose RMW read is in
flight, which shows neither que_wq_ready nor que_wq_rmw.

A read holds a younger write of its line until the cycle after its column
command, one cycle longer than its valid bit. The hold enters the registered
readiness of the write entry from the next state of the read entries, and
leaving the column command out of it keeps ``sch_col_entry`` off that path.
The pick of the write is only delayed, so the WAR rule is kept.

The checkers assert these rules in every cycle:

=========================  ============  ===================================================
assertion                  checker       property
=========================  ============  ===================================================
a_join_out, a_merge_out    pv_que_chk    a join or merge goes only into an entry that is
                                         out in that cycle
a_join_rested              pv_que_chk    no join into a resting entry or one written in
                                         the previous cycle
a_merge_rested             pv_que_chk    no merge into a resting entry
a_read_out_run,            pv_que_chk    joins or merges keep a valid entry out of at most
a_write_out_run                          two picks in a row
a_new_read_free            pv_que_chk    que_rq_new names an entry that is not valid
a_fill_not_offered         pv_que_chk    the entry of wdp_fill_done shows neither
                                         que_wq_ready nor que_wq_rmw
a_view_ready, _rmw,        pv_que_chk    the registered view fields equal their form
_mask, _rmw_mask,                        from the entry flops, the word flags and the
_capped, _write_out,                     stage registers of the cycle
_read_out
a_pick_col_snapshot,       pv_sch_chk    every pick in the register came from an entry
_act_snapshot,                           that was valid and not out, with the kind and
_pre_snapshot                            mask of its readiness
a_wq_alloc_one             pv_sch_chk    at most one que_wq_alloc pulse a cycle
a_rq_new_free              pv_sch_chk    que_rq_new names an entry that is not valid
=========================  ============  ===================================================

The read report (que_rins_*), the copy request (que_cpy_*), the merge
(que_wm_*) and the new-entry port (que_rq_new_*) come out of the entry-write
stage combinationally. que_rins_slot passes rdp_free_slot through, so two
insertions in consecutive cycles never take the same slot. que_rq_both,
que_rq_capped, que_wq_capped and que_rank_pend are registered and trail by
one cycle.

pv_sch never picks in cycle N+1 the entry it picked in cycle N, and it gives
pv_que its column pick register (sch_pick_col_*) straight from the flops. pv_que
neither merges into nor joins the entry held there, so that entry keeps the
kind and mask it was picked with through its bundle cycle. A write or scrub in
the entry-write stage whose entry is held waits, like one whose entry rests.
A second entry for the line is not allocated in its place, because the pick
may still be dropped and two open entries of one line could issue out of
order. Once the column command has issued, the write allocates a new entry.

que_wq_rmw drops once PV_FILL_DEPTH reads are in flight, which the fill FIFO of
pv_wdp holds. The pick takes an RMW read only while que_wq_rmw_room is high,
which needs fewer than PV_FILL_DEPTH-1 in flight, because a read picked in the
cycle before may still issue and raise the count. An RMW read in the pick
register therefore always has room in its bundle cycle. Coalescing is done in
pv_que at the entry-write stage.

=========================  ========  =========================================================
sch_pick_col_valid         1         the column pick register holds a command for this
                                     cycle's bundle, whether or not it issues
sch_pick_col_wq            1         its entry is in the write queue (RMW or WR)
sch_pick_col_entry         6         its read-queue or write-queue entry
=========================  ========  =========================================================

Issued commands, pv_sch to pv_phy and the data path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
sch_cmd_valid              4         per phase: a command is issued in this cycle
sch_cmd_rank               4x2       per phase: its rank
sch_cmd_addr               4x24      per phase: its DFI address word with the opcode
sch_col_valid              1         one of them is a column command
sch_col_phase              2         its phase
sch_col_kind               2         RD, RMW (read for a write entry) or WR
sch_col_entry              6         read-queue entry (RD) or write-queue entry (RMW, WR)
sch_col_dest               7         slot (RD) or write-queue entry (RMW, WR)
sch_col_mask               8         words of the burst
sch_col_line               29        line address, for logs and scrubs
sch_act_valid/_mask        1, 8      an ACT is issued and the sectors it opens
sch_quiet                  1         nothing issued since reg_upd_stop rose
=========================  ========  =========================================================

The bundle may be combinational from pv_sch's pick register through the phase
assignment. pv_phy registers the bundle, so a command issued in cycle N is on the DFI in
cycle N+1 at its phase. The device-clock time of that command is
``T = 4(N+1) + phase``.

When pwr_cmd_valid is high in cycle N, the bundle of cycle N carries pv_pwr's
command alone, on phase 0, and pv_sch issues nothing of its own. From the
cycle after a pwr_rank_block bit rises, pv_sch issues no ACT, PRE, RD or WR to
that rank. pv_sch issues nothing before pwr_init_done, no RD while rdp_skip_rd
is high, and no RD or RMW read while phy_rd_pause is high.

The pick of cycle N chooses the bundle of cycle N+1, so pv_pwr and pv_rdp also
give the value that pwr_cmd_valid, pwr_rank_block and rdp_skip_rd will have in
the next cycle (pwr_cmd_next, pwr_block_next and rdp_skip_next). The bound
checkers assert in every cycle that each equals its signal of the next cycle.
rdp_skip_next is the input of the flop behind rdp_skip_rd. pwr_cmd_next and
pwr_block_next are flops of their own, and pwr_cmd_valid and pwr_rank_block
are their registers.

Data beats
~~~~~~~~~~

=========================  ========  =========================================================
wdp_wb_valid/_beats        1, 576    encoded beats of one WR, beat k in slice k, two cycles
                                     after its sch_col. The valid is a flop and the beats are
                                     the RAM output through the encoder, so pv_phy registers
                                     them. pv_phy pairs them with WR commands in order.
phy_rd_valid               2         read bursts, in command order from bit 0, each the cycle
                                     after its last beat was on dfi_rddata, or one a cycle
                                     while flushing
phy_rd_kind, _dest, _mask  2x.       per burst, as on sch_col, with phy_rd_line
phy_rd_start               2x4       per burst, lane of its first beat: 0 to 7 in the DFI
                                     cycle before the one captured, 8 to 15 in that cycle.
                                     The second burst always starts at 9 or later.
phy_rd_err                 2         per burst: beats missing or out of place, or flushed after
                                     an error
phy_rd_lanes               576       the lanes of the DFI cycle captured, every cycle
phy_err_event              1         pulse: a missing or unexpected beat was seen
phy_rd_pause               1         from an error until every read in flight has been flushed
phy_idle                   1         no read in flight and no write beat waiting
=========================  ========  =========================================================

Inside the insertion path
~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
msk_ins_valid ... _tag     .         the granted read in the CAM stage: port, line, mask, QoS
                                     and tag, all flops
msk_ins_pred               8         predicted words outside the demand, read from the table in
                                     the CAM stage (combinational)
msk_ins_kill               1         an older read of the same port waits to be replayed, so
                                     this one is turned back too (combinational)
que_ins_fail               1         the read in the entry-write stage was turned back
que_ins_wait               1         it waits on the RMW fill of entry que_ins_wait_entry
que_rins_valid, _mask      1, 8      the insertion report, also taken by pv_msk for training
=========================  ========  =========================================================

A read that is turned back goes into a replay FIFO of three entries at its
port in pv_msk. While that FIFO holds a read, the port is offered no new read
and younger reads of the port that reach the entry-write stage are turned back
behind it. Replays go one at a time, oldest first, and a read that waits on a
fill stays parked until the fill completes or its entry is freed.

An entry picked in the CAM cycle is no longer valid in the entry-write cycle,
so it is never a join target. A read whose join target is held in pv_sch's
column pick register in its entry-write cycle is not joined either, whether or
not that pick issues, and neither is a read whose target rests or whose line
is that of the read entry written in the cycle before (see "Queue view"). Such
a read takes an entry and a slot of its own, under the same conditions as any
new read. When the pick is dropped, or the target only rests, the target stays
queued beside the new entry of the same line, which the read queue allows.
pv_sch issues a picked read whose entry is held in the join cycle, so the case
can occur at the top level. The queue testbench covers it in
``unit_que_join_target_picked`` and, with dropped picks, in
``unit_que_pick_dropped``. ``unit_que_join_after_out`` covers targets that
rest or are new, ``unit_que_merge_after_out`` writes that wait on a resting
entry, and ``unit_que_merge_every_cycle`` a line written in every cycle.
``unit_que_view_word_races`` checks the write view in every cycle against the
testbench's buffer model while merges and fills change the words of an entry
in the cycle it turns ready.

Inside the command group
~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
bnk_open, _row,            .         per bank: open, open row, open sectors, latched mask,
_open_mask, _lat_valid,              the row the mask was latched for
_lat_mask, _lat_row
bnk_col/act/pre_ahead      64x3      earliest phase two cycles on, code {legal, phase}
bnk_col/act/pre_now        64x3      earliest phase in this cycle (combinational from flops)
bst_col_ahead, _now        32x3      per {kind, rank, bank group}
act_rrd_ahead, _now        16x3      tRRD per {rank, bank group}
act_fit_ahead              4x16x3    window fit per {rank, cost} from flops, for costs of 1 to
                                     16 (an ACT cost plus the ACT in between)
act_fit_now                4x8x3     window fit per {rank, ACT cost} from flops
act_hold                   4         per rank: held by the starvation guard, sch_starve of
                                     the cycle before
sch_starve                 4         per rank: the rank's first age-capped request in pick
                                     order has its ACT refused for budget (combinational)
sch_pre_row                16        row the issued PRE latched its mask for
=========================  ========  =========================================================

The readiness stage (cycle 3) classifies every candidate as hit, sector miss,
row conflict, widening PRE or ACT from its own status flops, and the pick stage
(cycle 4) chooses one column command, one ACT and one PRE. Readiness applies
the bundle of its own cycle exactly:

- a PRE closes its bank and latches its mask, and starts tRP when the bank was
  open,
- an ACT opens its row in the latched sectors and starts tRCD and tRAS,
- a column command starts tRTP or the write recovery of its bank, and moves the
  bus and spacing codes of every column class,
- PREA closes every bank of its rank, and PREA, REF and SRE clear the latches.

Classification uses the demand words. A read is a hit when its demand words
are open, and its column command moves the demand words and the predicted
words that are open, which is the mask on ``sch_col_mask`` and in the RD
address word. A PRE latches the demand and predicted words of every queued
request to its bank and row, or 0xFF in full-row mode. A read whose demand
words fit the latched mask widens it for its predicted words only while the
bank's ACT code is not legal, so a prediction never delays an ACT that could
issue.

When the picked PRE widens the latched mask for the bank and row that the
picked ACT opens, the PRE takes the first phase the column command leaves
free, the ACT the first legal phase after it, and the ACT opens the widened
mask. The widened cost is known too late to look up, so the ACT is checked
against the window and fed back at eight sectors, while pv_act is charged the
PRE's mask. A pair that does not fit sends the PRE alone, and the ACT waits
for the widened latch. An ACT whose request has reached the age cap goes alone
instead, and the PRE is dropped, but only when no phase after the first one
has room for eight sectors and the ACT's timing. That choice reads the
``_now`` codes of the ACT alone and not the column command's outcome, so the
mask charged to pv_act (``sch_act_mask``) is selected before the placement is
known.

pv_bnk applies the four phases of a bundle in parallel. A bundle holds at most
one ACT, one PRE and one column command, or one pv_pwr command, so every bank
meets at most one command of each kind and each timer needs one compare at
most. The stepped loads ``p + t - 4`` of every rule are tabled per phase a
cycle ahead from the timing registers, the WR to PRE loads also per burst
length, and a command selects its entry by phase. An ACT loads its bank's
timers outright, because a legal ACT finds the ACT and PRE timers run out and
follows the ACT that set the column timer. A PRE, a PREA or a column command
keeps the later of the table entry and the running timer. When the PRE to the
ACT's bank comes in an earlier phase, the ACT opens the mask that PRE latches.
The tables lag the registers by one cycle, which is safe because nothing
issues in the cycle after a shadow update. The bound checker asserts the
bundle shape and that rule.

pv_act keeps the ACTs of each rank in a FIFO with their release times and
costs. Both of its window-fit codes are registered. ``act_fit_now`` is formed
a cycle ahead from the four FIFO heads of the next cycle, as a per-phase
thermometer of room for 1 to 16 sectors. Up to two entries pop in a cycle, so
these heads are taken from the six oldest entries. The issued ACT arrives
late from the bundle stage, so it is applied last. At each phase of the next
cycle before its own release it shifts its rank's room by its cost, and each
code takes the first phase with room. ``act_fit_ahead`` shifts the room left
after the heads are taken off by the issued cost in the same way.

The issued ACT is decoded into one-hot selects by phase, rank and bank group.
Its tRRD loads (the phase plus tRRD_L or tRRD_S) depend only on its phase and
the configuration, so they are formed once with their stepped values and
codes and selected by the phase. Each timer compares itself against the load
of every phase ahead of the ACT, and the ACT picks the timer's next value and
codes from these in the last gates. ``act_rrd_now`` has its own flops,
loaded with the code of the next timer value, so that the timers drive only
their own update.

pv_bst keeps one timer per column class and one burst end per rank, and works
like pv_bnk. Its loads, less the step of the cycle and saturated at zero,
are formed as 152 entries of 10 bits from 29 base registers, so they wait
only on flops. The base registers join tCCD and the bus rule of the same rank
per burst length, and tWTR and the bus rule per bank group, so one entry
covers every rule a class meets. A column command then needs its decode, a
one-hot key of its kind, phase and burst clocks (40 keys), one AND-OR over
the keys for each relation to the class (same rank and bank group, same rank,
other rank) and one compare tree with the stepped timer. The burst clocks are
decoded one-hot from one-hot counts of the mask rather than through an adder.
The base registers take the configuration every cycle, during reset too, so
they need no reset and no ready flag. They lag the registers by one cycle,
which is safe for the same reason as in pv_bnk. pv_bst drives both of its
codes from its timer flops, so ``bst_col_ahead`` is exact for two cycles on
when no column command issues in between, like the bank codes.

While an age-capped or both-mode read hits its open row, no write column
command goes to its rank until the read has issued, because a stream of
writes would otherwise keep pushing its write-to-read turnaround out. An
age-capped write passes this hold once a read has been its rank's last column
command. Under the row ownership of latches a stream of capped reads that hit
in turn held a capped write past the 6,000-cycle bound of
``unit_sch_open_sector_random`` (seed 1), and letting every capped write pass
starved the capped read of ``top_pick_capped_turns`` instead. With the rule
the two alternate on the rank.

Power, refresh and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
pwr_cmd_valid              1         pv_pwr issues pwr_cmd_addr to rank pwr_cmd_rank this cycle
pwr_rank_block             4         keep pv_sch off the rank, held until pv_pwr's own timers
                                     (tRFC, tXP, tXS, tMRD, tZQ) have run out, for a rank in
                                     power-down or self-refresh, and for every rank until init
                                     is done
pwr_cmd_next               1         pwr_cmd_valid of the next cycle (flops)
pwr_block_next             4         pwr_rank_block of the next cycle (a flop)
pwr_init_done              1         the scheduler may issue
pwr_quiet                  1         pv_pwr has no command left while reg_upd_stop is high
pwr_cke, _dram_rst_n,      .         levels for dfi_cke, dfi_reset_n and dfi_init_start
_init_start
bnk_rank_closed            4         every bank of the rank is closed and tRP has run out
bnk_rank_prea_ok           4         PREA to the rank is legal at phase 0 of this cycle
bst_rank_quiet             4         no burst of the rank is pending or on the data bus
que_rank_pend              4         the rank has queued requests
reg_cfg                    336       active register values, fields in pv_regs.vh
reg_init_start             1         pulse: software set CTRL.INIT
reg_upd_stop               1         hold issue, the shadow registers are copied once
                                     sch_quiet, pwr_quiet and phy_idle are all high
=========================  ========  =========================================================

pv_pwr claims a rank with pwr_rank_block before it sends the rank any
command, and holds the claim for at least ``PV_CLAIM_CYCLES`` (3) cycles
first. pv_sch picks nothing for a claimed rank, and a command picked before
the claim issues within that depth, so no rank command meets a command of
pv_sch that was picked before it. Both halves of the rule are asserted.

For a refresh, a power-down or a self-refresh entry, pv_pwr starts a
sequence for the rank and waits. It then issues one PREA unless
bnk_rank_closed is already high, and issues the REF, PDE or SRE once the rank
reads closed. The claim rises a cycle after the start, from a flop, and the
first command follows the claim by four cycles, one more than
``PV_CLAIM_CYCLES``, except on the forced path below, where the rank is
already claimed by its gap. Every rank is claimed from reset until init is
done, which covers the MRW and ZQC of the init sequence. A rank in power-down
or self-refresh stays claimed, so its PDX or SRX needs no wait.
bnk_rank_closed also waits for tRC, so a rank whose banks were all closed by
pv_sch a moment earlier still gets its PREA, which closes nothing and costs
one command cycle.

A power-down sequence is picked only for a rank with que_rank_pend low and
bst_rank_quiet high in the pick cycle and ``PWR.PD_IDLE`` idle cycles before
it. It is dropped at any step before the PDE is decided when que_rank_pend
rises or bst_rank_quiet falls for its rank, which catches the bursts of
commands that pv_sch picked before the claim. The claim then falls, a PREA
already decided still issues, and the idle count starts again from zero.
``PWR.PD_IDLE`` is read only at the pick, so a write that lands while a
sequence runs applies from the next sequence. A
request that reaches que_rank_pend after the decision finds the rank in
power-down, and it leaves with PDX once tCKE has run out. An SRE loads the
same tCKE timer, and the SRX of the rank waits for it, because the SoC may
lower pwr_sr_req as soon as the acknowledge rises, a few cycles after the last
SRE.

Both sequencers of pv_pwr, init and refresh, decide a command in the cycle
before pwr_cmd_next rises, so the command is on pwr_cmd_valid two cycles after
its decision. pwr_cmd_next is then the OR of one flop of each sequencer. The
sequencer state, the timers and the refresh credit all move at the decision,
so pv_pwr's own commands keep their spacing. The self-refresh exit is the
exception, because pwr_sr_ack is seen against the DFI, where the SRX lands
three cycles after its decision. The last SRX decision loads an exit wait with
tXS + 8 nCK, and ST_SR_XS ends once it is at 4 nCK or less, so the acknowledge
falls in the first cycle that starts tXS after the SRX reaches the DFI. The
init sequence decides in the cycle before its wait runs out, so its commands
issue in the cycle after. The refresh sequencer reads bnk_rank_closed,
bnk_rank_prea_ok and bst_rank_quiet at the decision. They still hold when the
command issues, because the rank is claimed and pv_sch sends it nothing. The
bank summary shows a PREA only from the cycle after its bundle, so a rank
whose PREA is in either command register does not count as closed.

Issue stops at the decision when reg_upd_stop is high. A command decided in
the cycle before the stop rises still issues in the cycle after, and
pwr_quiet rises only once no command is left.

pwr_block_next is a register, loaded from the inputs of the flops behind the
claim (the claim of the sequence, the gap claim, the timers, the command
registers, power-down, self-refresh and init), and pwr_rank_block is the
register of pwr_block_next. A sequence claims its rank from the second cycle
after its start until its last command is on the bundle, where the rank's
timer, power-down or self-refresh takes the claim over. A timer holds the
claim until it runs out. The gap claim is held from both gap_due and the next
value of gap_block_q. Early PREAs are decided from gap_block_q, and gap_due
falls in the same cycle as ``CTRL.REF_EN``, so gap_due alone would leave the
rank unclaimed for a cycle under a PREA already decided. The claims of
power-down, self-refresh and init follow their flags a cycle late, so every
rank stays claimed until two cycles after pwr_init_done rises.

Each rank keeps a refresh credit and a gap timer. The credit rises at every
tREFI tick and falls at every REF, from 8 refreshes pulled in to 8 postponed
beyond the one due. A rank takes an owed or pulled-in REF only after
``PV_REF_IDLE_CYCLES`` (16) cycles in a row with no queued request, no burst
pending and no claim, or after ``PWR.PD_IDLE`` cycles when power-down is on
and that is shorter, so pull-ins still come before PDE. One idle cycle is not
enough, because under row hits the queue of a busy rank empties for a cycle
between a column command and the next insertion. The tRFC after a REF does
not break the run while the rank still owes refreshes, so an idle rank that
owes several takes the next one as soon as tRFC has run out and catches up on
a postponed credit within a few tREFI. Pull-ins keep the full run after each
REF.

Every rank has its own tick accumulator, because the device counts a rank's
credit and gap from that rank's init ZQC. pv_pwr_init marks the cycle in which
each ZQC is on pwr_cmd_valid (pwr_init_rank_last), and the rank's accumulator,
credit and gap timer start from zero in the next cycle, which lines the ticks
up with the device's count. The ranks that get their ZQC early can therefore
owe several refreshes when init is done. The accumulator is held at zero while
``CTRL.REF_EN`` is clear and during self-refresh, so the count restarts at SRX.

The gap timer restarts at every REF and SRX, and at 8 x tREFI it claims the
rank for a forced refresh. Its 20-bit compare is registered before the claim,
so the claim comes a cycle after the limit. The forced refresh goes ahead of
every other sequence but a PDX.
A ninth owed refresh is forced the same way, so a rank under continuous
traffic postpones eight refreshes once and then takes one REF every tREFI.
When several ranks are due at once, the forced refreshes rotate from
the rank after the last one refreshed. Owed and pulled-in refreshes go to the
lowest idle rank first.

Ranks that fall due together must all be refreshed within one tREFI, so the
forced path is shortened in three ways:

- A forced rank is taken only once its gap claim is ``PV_CLAIM_CYCLES`` old
  and the rank reads closed, so it skips the settle wait and holds the
  sequencer for its REF alone. Until one can be taken, the sequencer starts
  no other sequence but a PDX. A rank taken while still inside tRAS would
  keep the ranks that are already closed waiting behind it.
- In a cycle in which the sequencer issues nothing, PREA goes to a forced
  rank with an old enough claim, so the tRP of several ranks runs together.
  Early PREAs are off during self-refresh entry, and there the sequencer
  takes a forced rank that can be precharged and sends the PREA itself.
- The REF issues from the close state as soon as the rank reads closed.

With these, four busy ranks that fall due in the same cycle stay within
9 x tREFI at tREFI 128 nCK and tRC 74 (``unit_pwr_all_busy_gap``). The path
still needs tRAS from the rank's last ACT, then tRP, and the claim, so a tREFI
shorter than about 100 nCK at the reset timing cannot be met for a busy rank.
