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
3      forwarding coverage check, pv_que entry write, bank state lookup for the
       new entry
4      pv_sch pick
5      pv_bst phase, pv_phy command register
6      command on the DFI
=====  ============================================================================

This meets the target of 6 cycles with no slack, so no unit may add a stage
on this path. The queue view shows a new entry in its allocation cycle,
straight from the pipeline register, so that readiness is computed in cycle 3.

Write lines skip pv_msk. They go from the ports to the 4:1 write arbiter and
the write-queue CAM in pv_que, and a burst's B waits until every one of its
lines is merged or allocated.

Return pipeline
~~~~~~~~~~~~~~~

When the last beat of a read is on ``dfi_rddata`` in cycle T:

=====  ============================================================================
cycle  stage
=====  ============================================================================
T+1    pv_phy alignment register, burst handed to pv_rdp
T+2    SECDED decode of the eight lanes
T+3    read buffer write, with a bypass of the whole line into the port's R
       register
T+4    RVALID
=====  ============================================================================

This meets the target of 4 cycles. The bypass is taken when the completing
slot holds the line the port sends next. Otherwise the port reads the slot
back later through its own read request.

Command issue
-------------

Every timer in pv_bnk, pv_act, pv_bst and pv_pwr counts nCK from the start of
the current controller cycle. A command is legal at phase p when its timer is
at most p. A command issued at phase p loads its timer with t + p, and every
cycle subtracts 4.

In one cycle pv_sch may issue one column command, one ACT and one PRE, to
three different banks and in three different phases. pv_bst places the column
command first, then the ACT and the PRE take the earliest free legal phases.
When pv_pwr issues, its command owns the cycle alone on phase 0.

Feedback loop
~~~~~~~~~~~~~

Readiness is computed a cycle ahead and registered. The age cap and the QoS
class of every candidate are registered with it, and the age order is kept as
pairwise flops in pv_sch_age. From these flops alone, and in parallel with the
candidate sets, pv_sch_pick forms for every pair of candidates whether one
goes ahead of the other. Each pick is then its set, an AND with the
candidate's priority row and a 112-input NOR, followed by the one-hot select
of the winner's fields.

The commands of cycle N are fed back into the pick of cycle N+1, and that pick
applies exactly the rules the timers will apply a cycle later. For each slot
the feedback carries rank, bank group, bank, queue entry and phase, and for an
ACT its sector cost. Pick N+1 drops:

- candidates of the same bank or the same entry,
- column candidates in the same rank and bank group where tCCD_L does not fit,
- ACTs in the same rank and bank group where tRRD_L does not fit,
- ACTs whose cost no longer fits the rank's window.

It never blocks a whole rank, because that would cap a rank at one ACT per
8 nCK and miss the activation-rate target. This is the only single-cycle loop
in the command path. We keep it short as follows:

- The bank and kind of each candidate are compared from copies registered a
  cycle earlier. Both change only in the entry's allocation cycle, when the
  entry cannot be picked, so the copies are exact for every pickable entry.
- The tCCD and tRRD codes for each phase of the previous command are tabled
  from the spacing registers a cycle early.
- The ACT in between shifts the window-fit codes of its own rank by its cost,
  once per rank, ahead of the per-candidate select. No candidate has an adder.
- The priority rows do not depend on the feedback, so the loop holds only the
  compares, the AND-NOR of the pick and the field select.

Pick rules
~~~~~~~~~~

- Within a mode the order is age-capped first, then QoS class, then row hit,
  then oldest. The column, ACT and PRE picks each take the first candidate of
  their set in the order age cap, class, age.
- A request is of the high class when its QoS is at or above
  ``QOS.CLASS_THR``. Class and age cap are taken from the queue view of the
  cycle before the pick, the one the readiness was computed from.
- A row hit needs the bank open in the same row and the mask inside the open
  sectors.
- A sector or row miss gets a PRE with its mask, widened by the masks of other
  queued requests to the same bank and row seen in the same cycle. A PRE for a
  row conflict waits while a queued request in the current mode hits the open
  row, unless the conflicting request has reached the age cap.
- A request that arrives for the row about to be opened, between its PRE and
  its ACT, with a mask outside the latched one, gets a second PRE with the
  union.
- pv_act refuses an ACT that would take the rank past 32 sector activations in
  the window. Every rank has its own starvation guard. When the first
  age-capped request of a rank in pick order has its ACT refused, no other ACT
  goes to that rank until it fits, at most one tFAW later, because cheaper
  ACTs would otherwise starve an 8-sector one. Any number of ranks can be held
  at once.

pv_sch enters write mode at the high watermark or when a write reaches the age
cap. It returns to read mode at the low watermark, or when no write can issue
and reads wait. Age-capped requests, reads that hold back an aged write under
the WAR rule, RMW reads and scrub re-reads are eligible in both modes.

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
response tables      64 tags per port     flops in pv_port, linked per ID
copy FIFO            4 lines              flops in pv_rdp
RMW fill FIFO        4 lines              flops in pv_wdp
===================  ===================  ==================================================

Every RAM sits behind ``pv_ram_1r1w``, which maps arrays over 4,096 bits to
the ASAP7 macros and keeps smaller ones in flops.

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
line would not merge, the line waits and WREADY falls. A read with a new ID
waits at the port while 16 IDs are in flight, and any read waits while its
64 tags are in use.

Timing and latency registers are shadowed. On an update pv_reg raises
``reg_upd_stop``, pv_sch and pv_pwr stop issuing, and the copy is made once
the data path is empty. The read latency must not move under traffic, because
read beats are matched to their bursts by time alone.

Clocks and resets
-----------------

clk (400 MHz) runs the core, the AXI ports and the DFI. The device clock is
1,600 MHz, four phases a cycle. pclk runs the APB front end only. Both resets
are active low, asserted asynchronously and released through ``pv_rst_sync``.

The APB front end passes each access to the register file through a request
and acknowledge crossing built from ``pv_sync``. The crossing tolerates a
reset of either side in mid-access. While the core is in reset the front end
answers every access at once with PSLVERR. A pclk reset alone loses only the
access in flight.

``pwr_sr_req`` enters through ``pv_sync``. Every other input is synchronous to
its own clock.

Ordering models
---------------

Two Murphi models in ``model/`` check the ordering rules before and alongside
the queue RTL. ``make model`` installs rumur, compiles each model with
``-O2 -mcx16`` and runs it with a limit of five minutes. Neither model is part
of CI.

- ``pv_order.m`` treats the units as message handlers at one line of two words,
  two ports, two read and two write entries, two buffer slots and at most two
  reads and two writes a run. It covers merging, forwarding through the copy
  FIFO, WAR, RMW fills, poison merging, scrubs, PHY errors on fills and
  coalescing. Any message that a state does not expect is an error. It leaves
  out timing, PHY errors on normal reads, the predictor's training, QoS and
  the response order. A run at three reads and three writes passed 69 million
  states before the limit cut it, so the model stays at two.
- ``pv_insert.m`` follows the pv_msk and pv_que insertion pipeline cycle by
  cycle with all its tables, and only the stalls and bypasses stated here. It
  leaves out poison, scrubs, PHY errors, port arbitration and bank state
  (readiness is modelled as the mask it was computed from).

================  ===========  ==========  ======
model             states       time        result
================  ===========  ==========  ======
pv_order          3,091,672    100 s       pass
pv_insert         233,721      39 s        pass
================  ===========  ==========  ======

Times are for two threads, measured with ``make model``. Every rule was also
run in a weakened form (a copy without the repeated lookup, a merge into a
picked entry, a fill over valid bytes, poison that follows the newest write, a
scrub dropped on a PHY error, a join into a picked entry, and more), and each
weakened form fails within a minute. The constants that select them are false
in the committed models.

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
que_rins_mask             8          the slot's delivered mask after this insertion
========================  =========  ==================================================

pv_que asserts que_rins_new only while rdp_free_valid is high and inserts for a
port only while its rdp_port_room bit is high. Every report adds one reference
of port ``que_rins_port`` to the slot. A fully forwarded read is reported like
any other and makes no DRAM access.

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
rdp_cpl_valid              1         pulse: a slot completed with one write that carried all
                                     of its words, shown here in the same cycle as that write
rdp_cpl_slot, _data                  7, 512 the slot and its whole line
rdp_cpl_err                8         per word: uncorrectable, poisoned or lost to a PHY error
rdp_cpl_mask               8         the slot's delivered mask
port_lrd_valid/_slot       1, 7      a port asks to read a done slot
rdp_lrd_ready              1         combinational grant, one port a cycle
rdp_lrd_valid              1         data of the granted read, exactly one cycle after the grant
rdp_lrd_data/_err/_mask              shared by the four ports, as for rdp_cpl
port_rel_valid/_slot       1, 7      the port drops one reference to a slot
=========================  ========  =========================================================

A port takes a line either from rdp_cpl, when the completing slot is the one
its next line waits on, or through port_lrd. It releases its reference once it
holds the data. A slot is free again when every reference is released.

Write buffer, pv_que and pv_wdp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
que_wm_valid               1         merge a line into entry que_wm_entry in this cycle
que_wm_alloc               1         the entry is new, clear its byte-valid and poison bits first
que_wm_strb/_data                    64/512 bytes to write
que_wm_poison              1         the write carries AWUSER poison
que_cpy_valid              1         copy words que_cpy_mask of entry que_cpy_entry into slot
                                     que_cpy_slot. Never asserted in the cycle after a
                                     sch_col WR, when the drain owns the read port.
wdp_word_full              384       per entry and word: all eight bytes valid
wdp_word_part              384       per entry and word: some but not all bytes valid
wdp_fill_done              1         pulse: the RMW fill of entry wdp_fill_done_entry is written
wdp_wr_stall               1         pv_que must not merge in this cycle, so that a waiting fill
                                     can take the write port
wdp_cpy_valid ...          .         the copy, one cycle after que_cpy_valid, to the copy FIFO
                                     of pv_rdp: slot, mask, data and per-word poison
=========================  ========  =========================================================

A merge is written in its own cycle and is seen by a copy or a drain read from
the next cycle on. A clean write of all eight bytes of a word clears its poison
bit, and every other merge ORs its poison in. A fill writes only bytes that are
still invalid and poisons a word only if it supplies at least one of its bytes.

RMW fill and scrub, pv_rdp to pv_wdp and pv_que
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
rdp_fill_valid             1         decoded data of an RMW or scrub read for entry rdp_fill_entry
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
later. A lost fill completes only words that already had a valid byte, so a
scrub-only entry is freed without a write.

Queue view, pv_que to pv_sch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per read-queue entry: que_rq_valid (holds an unissued read), que_rq_hold (not
pickable this cycle), que_rq_capped (age cap reached), que_rq_both (eligible in
both modes), que_rq_alloc (pulse on allocation, for the age order), bank
(``{rank, bg, ba}``), row, col, mask, slot and qos.

Per write-queue entry: que_wq_valid (holds a write not yet issued),
que_wq_ready (the write may be issued), que_wq_rmw (an RMW or scrub read of
que_wq_rmw_mask is wanted, eligible in both modes), que_wq_capped,
que_wq_alloc, bank, row, col, mask (every word with a valid byte) and qos.
que_wq_count counts valid write entries and que_rank_pend flags ranks with any
queued request.

que_rq_alloc pulses in the cycle the read entry is written, and in that cycle
the view of the entry already shows its new contents, taken from the insertion
pipeline register. pv_sch computes readiness in that same cycle, which keeps
the idle row-hit read within six cycles. The write-queue view is built from
flops alone, so que_wq_alloc pulses in the cycle after the merge that allocated
the entry, the first cycle in which que_wq_valid shows it. A widened entry
shows que_rq_hold in the cycle of the join and in the cycle after, because a
pick made from the old mask would leave out the new words.

The read report (que_rins_*), the copy request (que_cpy_*) and the merge
(que_wm_*) come out of the entry-write stage combinationally. que_rins_slot
passes rdp_free_slot through, so two insertions in consecutive cycles never
take the same slot, and que_wm_* looks at sch_col_* of the same cycle so that
no merge reaches an entry picked in that cycle. que_rq_both, que_rq_capped,
que_wq_capped and que_rank_pend are registered and trail by one cycle.
pv_sch never picks in cycle N+1 the entry it picked in cycle N, and
que_wq_rmw drops once PV_FILL_DEPTH-1 RMW reads are in flight because one more
can still be picked from the previous view. Coalescing is done in pv_que at
the entry-write stage.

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

Data beats
~~~~~~~~~~

=========================  ========  =========================================================
wdp_wb_valid/_beats        1, 576    encoded beats of one WR, beat k in slice k, two cycles
                                     after its sch_col. The valid is a flop and the beats are
                                     the RAM output through the encoder, so pv_phy registers
                                     them. pv_phy pairs them with WR commands in order.
phy_rd_valid               1         one read burst, in command order, the cycle after its last
                                     beat was on dfi_rddata. When two or three bursts end
                                     in one DFI cycle the later ones follow one a cycle.
phy_rd_kind, _dest, _mask  .         as on sch_col, with phy_rd_line            
phy_rd_beats               576       beat k in slice k
phy_rd_err                 1         beats missing or out of place, or flushed after an error
phy_err_event              1         pulse: a missing or unexpected beat was seen
phy_rd_pause               1         from an error until every read in flight has been flushed
phy_idle                   1         no read in flight and no write beat waiting
=========================  ========  =========================================================

Inside the insertion path
~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
msk_ins_valid ... _tag     .         the granted read in the CAM stage: port, line, mask, QoS
                                     and tag, all flops
msk_ins_kill               1         an older read of the same port waits to be replayed, so
                                     this one is turned back too (combinational)
que_ins_fail               1         the read in the entry-write stage was turned back
que_ins_wait               1         it waits on the RMW fill of entry que_ins_wait_entry
=========================  ========  =========================================================

A read that is turned back goes into a replay FIFO of three entries at its
port in pv_msk. While that FIFO holds a read, the port is offered no new read
and younger reads of the port that reach the entry-write stage are turned back
behind it. Replays go one at a time, oldest first, and a read that waits on a
fill stays parked until the fill completes or its entry is freed. A read whose
join target is picked in its entry-write cycle is also turned back, which
keeps the join decision off the scheduler's same-cycle pick.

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
act_fit_ahead, _now        4x8x3     window fit per {rank, ACT cost}
act_hold                   4         per rank: held by the starvation guard, sch_starve of
                                     the cycle before
sch_starve                 4         per rank: the rank's first age-capped request in pick
                                     order has its ACT refused for budget (combinational)
sch_pre_row                16        row the issued PRE latched its mask for
=========================  ========  =========================================================

The readiness stage (cycle 3) classifies every candidate as hit, sector miss,
row conflict, widening PRE or ACT against the ``_ahead`` codes, and the pick
stage (cycle 4) chooses one column command, one ACT and one PRE, age-capped
first and then oldest. The bundle stage (cycle 5) checks every picked command
against the ``_now`` codes and drops one that no longer fits, which keeps the
issued stream exact whatever the pick loop assumed. A widening PRE to a closed
bank is issued only for the row the mask was latched for, or for an age-capped
request. While an age-capped or both-mode read hits its open row and has met
tRCD, no write column command goes to its rank until the read has issued,
because a stream of writes would otherwise keep pushing its write-to-read
turnaround out.

Power, refresh and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ========  =========================================================
pwr_cmd_valid              1         pv_pwr issues pwr_cmd_addr to rank pwr_cmd_rank this cycle
pwr_rank_block             4         keep pv_sch off the rank, held until pv_pwr's own timers
                                     (tRFC, tXP, tXS, tMRD, tZQ) have run out, and for a rank
                                     in power-down or self-refresh
pwr_init_done              1         the scheduler may issue
pwr_quiet                  1         pv_pwr issues nothing while reg_upd_stop is high
pwr_cke, _dram_rst_n,      .         levels for dfi_cke, dfi_reset_n and dfi_init_start
_init_start                          
bnk_rank_closed            4         every bank of the rank is closed and tRP has run out
bnk_rank_prea_ok           4         PREA to the rank is legal at phase 0 of this cycle
bst_rank_quiet             4         no burst of the rank is pending or on the data bus
que_rank_pend              4         the rank has queued requests
reg_cfg                    332       active register values, fields in pv_regs.vh
reg_init_start             1         pulse: software set CTRL.INIT
reg_upd_stop               1         hold issue, the shadow registers are copied once
                                     sch_quiet, pwr_quiet and phy_idle are all high
=========================  ========  =========================================================
