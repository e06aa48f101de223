-- SIZES AND LIMITS
const
  NWORD : 2;
  NBYTE : 2;
  NPORT : 2;
  NRQ : 2;
  NWQ : 2;
  NSLOT : 2;
  NRET : 2;
  MAX_WRITES : 2;
  MAX_READS : 2;
  MAX_CE : 1;
  MAX_PHY : 1;

  -- Weakened rules, all false here. Each one brings back a failure that the
  -- rule it relaxes was written to stop.
  WEAK_COPY_NO_LOOKUP : false;   -- a delayed copy reads its first CAM hit
  WEAK_MERGE_PICKED : false;     -- merge into an entry whose write is picked
  WEAK_FILL_OVERWRITE : false;   -- fill writes bytes that are already valid
  WEAK_WAR_ALLOC_ONLY : false;   -- WAR hold taken at allocation only
  WEAK_POISON_NEWEST : false;    -- poison bit follows the newest write
  WEAK_FILL_POISON_ANY : false;  -- UE fill poisons even when it supplies nothing
  WEAK_SCRUB_DROP : false;       -- PHY error frees any entry holding a scrub
  WEAK_FREE_ON_RMW : false;      -- entry may be picked with its RMW in flight

type
  word_t : 0..NWORD-1;
  byte_t : 0..NBYTE-1;
  port_t : 0..NPORT-1;
  rq_t : 0..NRQ-1;
  wq_t : 0..NWQ-1;
  slot_t : 0..NSLOT-1;
  ret_t : 0..NRET-1;
  ver_t : 0..MAX_WRITES;           -- write number, 0 is the reset contents
  wcount_t : 0..MAX_WRITES;
  rcount_t : 0..MAX_READS;

  wmask_t : array [word_t] of boolean;
  bmask_t : array [word_t] of array [byte_t] of boolean;
  line_t : array [word_t] of array [byte_t] of ver_t;

  wq_entry_t : record
    busy : boolean;
    picked : boolean;               -- column command issued, drain pending
    valid : bmask_t;
    data : line_t;
    poison : wmask_t;
    scrub : wmask_t;                -- words a scrub still wants read
    inflight : boolean;             -- RMW read issued, fill not back
    war : array [rq_t] of boolean;  -- older unissued reads
  end;

  rq_entry_t : record
    busy : boolean;
    mask : wmask_t;
    slot : slot_t;
  end;

  slot_rec_t : record
    busy : boolean;
    mask : wmask_t;
    have : wmask_t;
    data : line_t;
    err : wmask_t;
    reader : array [port_t] of boolean;
    demand : array [port_t] of wmask_t;
    expect : line_t;                -- reference contents at insertion
    expect_bad : bmask_t;
    expect_taint : wmask_t;
  end;

  ret_kind_t : enum { RET_READ, RET_RMW };

  ret_rec_t : record
    kind : ret_kind_t;
    slot : slot_t;
    entry : wq_t;
    mask : wmask_t;
    data : line_t;
    bad : wmask_t;
  end;

  copy_rec_t : record
    valid : boolean;
    slot : slot_t;
    mask : wmask_t;
    data : line_t;
    poison : wmask_t;
  end;

  late_copy_t : record
    valid : boolean;
    slot : slot_t;
    entry : wq_t;
    mask : wmask_t;
  end;

  port_rec_t : record
    pending : boolean;
    demand : wmask_t;
  end;

var
  -- DRAM
  mem : line_t;
  mem_bad : wmask_t;

  -- queues and buffers
  wq : array [wq_t] of wq_entry_t;
  rq : array [rq_t] of rq_entry_t;
  slot : array [slot_t] of slot_rec_t;
  ret : array [ret_t] of ret_rec_t;
  ret_count : 0..NRET;
  copy_fifo : copy_rec_t;
  late_copy : late_copy_t;
  scrub_req : boolean;
  scrub_mask : wmask_t;
  port : array [port_t] of port_rec_t;

  -- reference model
  ref : line_t;
  ref_bad : bmask_t;
  ref_taint : wmask_t;              -- bad at some time since the last clean full write

  -- budgets
  writes : wcount_t;
  reads : rcount_t;
  delivered : rcount_t;
  ce_count : 0..MAX_CE;
  phy_count : 0..MAX_PHY;

-- HELPERS
function bit(v : 0..15; i : 0..3) : boolean;
var x : 0..15;
begin
  x := v;
  for k : 0..3 do
    if k < i then x := x / 2; end;
  end;
  return x % 2 = 1;
end;

function word_full(e : wq_t; w : word_t) : boolean;
begin
  return forall b : byte_t do wq[e].valid[w][b] end;
end;

function word_any(e : wq_t; w : word_t) : boolean;
begin
  return exists b : byte_t do wq[e].valid[w][b] end;
end;

function word_part(e : wq_t; w : word_t) : boolean;
begin
  return word_any(e, w) & !word_full(e, w);
end;

function rmw_wanted(e : wq_t) : boolean;
begin
  return exists w : word_t do
    word_part(e, w) | (wq[e].scrub[w] & !word_full(e, w))
  end;
end;

function entry_empty(e : wq_t) : boolean;
begin
  return forall w : word_t do !word_any(e, w) end;
end;

-- The one entry of the line that still takes merges, or -1.
function open_entry() : -1..NWQ-1;
begin
  for e : wq_t do
    if wq[e].busy & (!wq[e].picked | WEAK_MERGE_PICKED) then
      return e;
    end;
  end;
  return -1;
end;

function any_write_entry() : boolean;
begin
  return exists e : wq_t do wq[e].busy end;
end;

function mask_empty(m : wmask_t) : boolean;
begin
  return forall w : word_t do !m[w] end;
end;

function slots_of(p : port_t) : 0..NSLOT;
var n : 0..NSLOT;
begin
  n := 0;
  for s : slot_t do
    if slot[s].busy & slot[s].reader[p] then n := n + 1; end;
  end;
  return n;
end;

function read_idle() : boolean;
begin
  return (forall r : rq_t do !rq[r].busy end)
       & (forall s : slot_t do !slot[s].busy end)
       & ret_count = 0 & !copy_fifo.valid & !late_copy.valid;
end;

procedure clear_wq(e : wq_t);
begin
  undefine wq[e];
  wq[e].busy := false;
end;

procedure clear_slot(s : slot_t);
begin
  undefine slot[s];
  slot[s].busy := false;
end;

procedure clear_rq(r : rq_t);
begin
  undefine rq[r];
  rq[r].busy := false;
end;

procedure push_ret(rec : ret_rec_t);
begin
  assert ret_count < NRET "return path overflow";
  ret[ret_count] := rec;
  ret_count := ret_count + 1;
end;

procedure pop_ret();
begin
  for i : ret_t do
    if i < NRET - 1 then
      ret[i] := ret[i + 1];
    end;
  end;
  undefine ret[NRET - 1];
  ret_count := ret_count - 1;
end;

procedure slot_write(s : slot_t; m : wmask_t; d : line_t; bad : wmask_t);
begin
  if !slot[s].busy then
    error "data for a free slot";
  end;
  for w : word_t do
    if m[w] then
      if !slot[s].mask[w] then error "word outside the slot mask"; end;
      if slot[s].have[w] then error "word written twice"; end;
      slot[s].have[w] := true;
      slot[s].data[w] := d[w];
      slot[s].err[w] := bad[w];
    end;
  end;
end;

-- Merge one write line into entry e, newest byte wins.
procedure merge(e : wq_t; strb : bmask_t; v : ver_t; pois : boolean);
var full_clean : boolean;
begin
  for w : word_t do
    if exists b : byte_t do strb[w][b] end then
      full_clean := !pois & forall b : byte_t do strb[w][b] end;
      if WEAK_POISON_NEWEST then
        wq[e].poison[w] := pois;
      elsif full_clean then
        wq[e].poison[w] := false;
      else
        wq[e].poison[w] := wq[e].poison[w] | pois;
      end;
      for b : byte_t do
        if strb[w][b] then
          wq[e].valid[w][b] := true;
          wq[e].data[w][b] := v;
        end;
      end;
    end;
  end;

  -- WAR: every read already inserted is older than this data
  if !WEAK_WAR_ALLOC_ONLY then
    for r : rq_t do
      if rq[r].busy then wq[e].war[r] := true; end;
    end;
  end;
end;

procedure alloc_wq(e : wq_t);
begin
  wq[e].busy := true;
  wq[e].picked := false;
  wq[e].inflight := false;
  for w : word_t do
    wq[e].poison[w] := false;
    wq[e].scrub[w] := false;
    for b : byte_t do
      wq[e].valid[w][b] := false;
      wq[e].data[w][b] := 0;
    end;
  end;
  for r : rq_t do
    wq[e].war[r] := rq[r].busy;
  end;
end;

-- Reference: a read must return exactly this line.
procedure ref_write(strb : bmask_t; v : ver_t; pois : boolean);
begin
  for w : word_t do
    if forall b : byte_t do strb[w][b] end then
      ref_taint[w] := pois;
    elsif pois & exists b : byte_t do strb[w][b] end then
      ref_taint[w] := true;
    end;
    for b : byte_t do
      if strb[w][b] then
        ref[w][b] := v;
        ref_bad[w][b] := pois;
      end;
    end;
  end;
end;

-- Deliver slot s to port p and check every demanded word.
procedure deliver(s : slot_t; p : port_t);
begin
  for w : word_t do
    if slot[s].demand[p][w] then
      if slot[s].err[w] then
        if !(slot[s].expect_taint[w]
             | exists b : byte_t do slot[s].expect_bad[w][b] end) then
          error "good word delivered as bad";
        end;
      else
        if exists b : byte_t do slot[s].expect_bad[w][b] end then
          error "bad word delivered as good";
        end;
        for b : byte_t do
          if slot[s].data[w][b] != slot[s].expect[w][b] then
            error "read returned stale or foreign data";
          end;
        end;
      end;
    end;
  end;
end;

-- READ INSERTION
-- A read that meets a partly written word waits at its port, and the port
-- retries it with the same demand.
ruleset p : port_t; m : 1..3; widen : boolean; join : boolean; late : boolean do
  rule "read insert"
    slots_of(p) = 0
    & ((port[p].pending & m = 1) | (!port[p].pending & reads < MAX_READS))
    & (!late | (WEAK_COPY_NO_LOOKUP & !late_copy.valid))
  ==>
  var
    e : -1..NWQ-1;
    deliver_mask : wmask_t;
    copy_mask : wmask_t;
    dram_mask : wmask_t;
    blocked : boolean;
    pointless : boolean;
    target : -1..NRQ-1;
    free_rq : -1..NRQ-1;
    free_slot : -1..NSLOT-1;
    s : slot_t;
  begin
    if !port[p].pending then
      port[p].demand[0] := m % 2 = 1;
      port[p].demand[1] := m >= 2;
    end;
    e := open_entry();
    blocked := false;
    pointless := false;
    target := -1;
    free_rq := -1;
    free_slot := -1;

    -- predictor widens only a read with no write entry
    for w : word_t do
      deliver_mask[w] := port[p].demand[w] | (widen & e = -1);
    end;
    if widen & (e != -1 | forall w : word_t do port[p].demand[w] end) then
      pointless := true;
    end;

    -- coverage check
    for w : word_t do
      copy_mask[w] := false;
      dram_mask[w] := deliver_mask[w];
      if e != -1 & deliver_mask[w] then
        if word_part(e, w) then
          blocked := true;
        elsif word_full(e, w) then
          copy_mask[w] := true;
          dram_mask[w] := false;
        end;
      end;
    end;

    -- coalescing
    if join then
      if any_write_entry() then
        pointless := true;
      else
        for r : rq_t do
          if rq[r].busy & target = -1 then target := r; end;
        end;
        if target = -1 then pointless := true; end;
      end;
    end;
    if late & (mask_empty(copy_mask) | join) then
      pointless := true;
    end;

    for r : rq_t do
      if !rq[r].busy & free_rq = -1 then free_rq := r; end;
    end;
    for i : slot_t do
      if !slot[i].busy & free_slot = -1 then free_slot := i; end;
    end;

    if !pointless & !blocked & !join then
      if free_slot = -1 then blocked := true; end;
      if !mask_empty(dram_mask) & free_rq = -1 then blocked := true; end;
      if !mask_empty(copy_mask) & copy_fifo.valid & !late then blocked := true; end;
    end;

    if pointless then
      -- this choice repeats another one
    elsif blocked then
      if !port[p].pending then
        port[p].pending := true;
        reads := reads + 1;
      end;
    else
      if !port[p].pending then reads := reads + 1; end;
      if join then
        s := rq[target].slot;
        for w : word_t do
          if slot[s].mask[w] & slot[s].expect[w] != ref[w] then
            error "coalesced read sees a different line";
          end;
        end;
        for w : word_t do
          if deliver_mask[w] & !slot[s].mask[w] then
            rq[target].mask[w] := true;
            slot[s].mask[w] := true;
            slot[s].expect[w] := ref[w];
            slot[s].expect_taint[w] := ref_taint[w];
            slot[s].expect_bad[w] := ref_bad[w];
          end;
        end;
      else
        s := free_slot;
        slot[s].busy := true;
        for w : word_t do
          slot[s].mask[w] := deliver_mask[w];
          slot[s].have[w] := false;
          slot[s].err[w] := false;
          slot[s].expect_taint[w] := ref_taint[w];
          for b : byte_t do
            slot[s].data[w][b] := 0;
            slot[s].expect[w][b] := ref[w][b];
            slot[s].expect_bad[w][b] := ref_bad[w][b];
          end;
        end;
        for q : port_t do
          slot[s].reader[q] := false;
          for w : word_t do slot[s].demand[q][w] := false; end;
        end;
        if !mask_empty(dram_mask) then
          rq[free_rq].busy := true;
          rq[free_rq].mask := dram_mask;
          rq[free_rq].slot := s;
        end;
        if !mask_empty(copy_mask) then
          if late then
            late_copy.valid := true;
            late_copy.slot := s;
            late_copy.entry := e;
            late_copy.mask := copy_mask;
          else
            copy_fifo.valid := true;
            copy_fifo.slot := s;
            copy_fifo.mask := copy_mask;
            for w : word_t do
              if copy_mask[w] then
                copy_fifo.data[w] := wq[e].data[w];
              else
                for b : byte_t do copy_fifo.data[w][b] := 0; end;
              end;
              copy_fifo.poison[w] := copy_mask[w] & wq[e].poison[w];
            end;
          end;
        end;
      end;
      slot[s].reader[p] := true;
      slot[s].demand[p] := port[p].demand;
      port[p].pending := false;
      undefine port[p].demand;
    end;
  end;
end;

-- Only with WEAK_COPY_NO_LOOKUP: the copy finally gets the write buffer port
-- and reads whatever its old entry number now holds.
rule "late copy"
  late_copy.valid & !copy_fifo.valid
==>
begin
  copy_fifo.valid := true;
  copy_fifo.slot := late_copy.slot;
  copy_fifo.mask := late_copy.mask;
  for w : word_t do
    for b : byte_t do
      if late_copy.mask[w] & wq[late_copy.entry].busy then
        copy_fifo.data[w][b] := wq[late_copy.entry].data[w][b];
      else
        copy_fifo.data[w][b] := 0;
      end;
    end;
    copy_fifo.poison[w] := late_copy.mask[w] & wq[late_copy.entry].busy
                           & wq[late_copy.entry].poison[w];
  end;
  undefine late_copy;
  late_copy.valid := false;
end;

rule "copy to slot"
  copy_fifo.valid
==>
begin
  slot_write(copy_fifo.slot, copy_fifo.mask, copy_fifo.data, copy_fifo.poison);
  undefine copy_fifo;
  copy_fifo.valid := false;
end;

-- WRITE INSERTION
-- Strobe patterns: byte 0, word 0, word 1, whole line. Only a whole word 0
-- carries poison, which is enough to reach every poison merge rule.
ruleset pattern : 0..3; pois : boolean do
  rule "write insert"
    writes < MAX_WRITES & (!pois | pattern = 1)
    & (open_entry() != -1 | exists i : wq_t do !wq[i].busy end)
  ==>
  var
    e : -1..NWQ-1;
    strb : bmask_t;
    strobe : 1..15;
  begin
    switch pattern
      case 0: strobe := 1;
      case 1: strobe := 3;
      case 2: strobe := 12;
      else strobe := 15;
    end;
    for w : word_t do
      for b : byte_t do
        strb[w][b] := bit(strobe, w * NBYTE + b);
      end;
    end;

    e := open_entry();
    if e = -1 then
      for i : wq_t do
        if !wq[i].busy & e = -1 then e := i; end;
      end;
      if e != -1 then alloc_wq(e); end;
    end;

    writes := writes + 1;
    merge(e, strb, writes, pois);
    ref_write(strb, writes, pois);
  end;
end;

-- SCRUB REQUEST
rule "scrub insert"
  scrub_req
==>
var e : -1..NWQ-1;
begin
  e := open_entry();
  if e = -1 then
    for i : wq_t do
      if !wq[i].busy & e = -1 then e := i; end;
    end;
    if e != -1 then alloc_wq(e); end;
  end;

  -- dropped and counted when the queue is full
  if e != -1 then
    for w : word_t do
      if scrub_mask[w] & !word_full(e, w) then
        wq[e].scrub[w] := true;
      end;
    end;
  end;
  scrub_req := false;
  undefine scrub_mask;
end;

-- SCHEDULER
ruleset r : rq_t do
  rule "issue read"
    rq[r].busy & ret_count < NRET
  ==>
  var rec : ret_rec_t;
  begin
    rec.kind := RET_READ;
    rec.slot := rq[r].slot;
    rec.entry := 0;
    rec.mask := rq[r].mask;
    for w : word_t do
      rec.bad[w] := rq[r].mask[w] & mem_bad[w];
      for b : byte_t do
        if rq[r].mask[w] then rec.data[w][b] := mem[w][b]; else rec.data[w][b] := 0; end;
      end;
    end;
    push_ret(rec);
    clear_rq(r);
    for e : wq_t do
      if wq[e].busy then wq[e].war[r] := false; end;
    end;
  end;
end;

ruleset e : wq_t do
  rule "issue rmw read"
    wq[e].busy & !wq[e].picked & !wq[e].inflight & rmw_wanted(e)
    & ret_count < NRET
  ==>
  var rec : ret_rec_t;
  begin
    rec.kind := RET_RMW;
    rec.slot := 0;
    rec.entry := e;
    for w : word_t do
      rec.mask[w] := word_part(e, w) | (wq[e].scrub[w] & !word_full(e, w));
      rec.bad[w] := rec.mask[w] & mem_bad[w];
      for b : byte_t do
        if rec.mask[w] then rec.data[w][b] := mem[w][b]; else rec.data[w][b] := 0; end;
      end;
    end;
    push_ret(rec);
    wq[e].inflight := true;
  end;

  rule "pick write"
    wq[e].busy & !wq[e].picked
    & !rmw_wanted(e) & (WEAK_FREE_ON_RMW | !wq[e].inflight)
    & (forall r : rq_t do !wq[e].war[r] end)
    & !entry_empty(e)
  ==>
  begin
    -- the device takes the burst in command order
    for w : word_t do
      if word_any(e, w) then
        if !word_full(e, w) then
          error "partial word written to DRAM";
        end;
        mem[w] := wq[e].data[w];
        mem_bad[w] := wq[e].poison[w];
      end;
    end;
    wq[e].picked := true;

    -- the drain follows at once unless merges into a picked entry are modelled
    if !WEAK_MERGE_PICKED then
      if wq[e].inflight & !WEAK_FREE_ON_RMW then
        error "entry freed with its fill outstanding";
      end;
      clear_wq(e);
    end;
  end;

  rule "drain write"
    WEAK_MERGE_PICKED & wq[e].busy & wq[e].picked
  ==>
  begin
    if wq[e].inflight & !WEAK_FREE_ON_RMW then
      error "entry freed with its fill outstanding";
    end;
    clear_wq(e);
  end;
end;

-- RETURN PATH
ruleset ce : boolean; phy : boolean; w_ce : word_t do
  rule "return"
    ret_count > 0
    & (!ce | (ce_count < MAX_CE & !scrub_req & ret[0].kind = RET_READ
              & ret[0].mask[w_ce] & !phy))
    & (!phy | (phy_count < MAX_PHY & ret[0].kind = RET_RMW))
    & (ce | w_ce = 0)
  ==>
  var
    rec : ret_rec_t;
    e : wq_t;
    supplied : boolean;
  begin
    rec := ret[0];
    pop_ret();
    if ce then ce_count := ce_count + 1; end;
    if phy then phy_count := phy_count + 1; end;

    if rec.kind = RET_READ then
      slot_write(rec.slot, rec.mask, rec.data, rec.bad);
      if ce then
        scrub_req := true;
        for w : word_t do scrub_mask[w] := w = w_ce; end;
      end;
    else
      e := rec.entry;
      if !wq[e].busy | !wq[e].inflight then
        error "fill for an entry that is not waiting for one";
      end;
      wq[e].inflight := false;

      if phy then
        if WEAK_SCRUB_DROP & exists w : word_t do wq[e].scrub[w] end then
          clear_wq(e);
        else
          -- partial words are written with their lost bytes poisoned, and the
          -- scrub words of the read are not read again
          for w : word_t do
            if rec.mask[w] then wq[e].scrub[w] := false; end;
            if word_part(e, w) then
              for b : byte_t do
                if !wq[e].valid[w][b] then
                  wq[e].valid[w][b] := true;
                  wq[e].data[w][b] := 0;
                  ref_bad[w][b] := true;
                  ref_taint[w] := true;
                end;
              end;
              wq[e].poison[w] := true;
            end;
          end;
        end;
      else
        for w : word_t do
          if rec.mask[w] & rec.bad[w] & !word_any(e, w) then
            -- an empty scrub word takes no bad data and is not read again
            wq[e].scrub[w] := false;
          elsif rec.mask[w] then
            supplied := false;
            for b : byte_t do
              if !wq[e].valid[w][b] | WEAK_FILL_OVERWRITE then
                if !wq[e].valid[w][b] then supplied := true; end;
                wq[e].valid[w][b] := true;
                wq[e].data[w][b] := rec.data[w][b];
              end;
            end;
            if rec.bad[w] & (supplied | WEAK_FILL_POISON_ANY) then
              wq[e].poison[w] := true;
            end;
            wq[e].scrub[w] := false;
          end;
        end;
      end;

      -- an entry left with nothing to write or read is freed
      if wq[e].busy then
        if entry_empty(e) & !rmw_wanted(e) then clear_wq(e); end;
      end;
    end;
  end;
end;

-- RESPONSE
ruleset p : port_t; s : slot_t do
  rule "deliver"
    slot[s].busy & slot[s].reader[p]
    & (forall w : word_t do slot[s].have[w] = slot[s].mask[w] end)
  ==>
  begin
    deliver(s, p);
    delivered := delivered + 1;
    slot[s].reader[p] := false;
    undefine slot[s].demand[p];
    if forall q : port_t do !slot[s].reader[q] end then
      clear_slot(s);
    end;
  end;
end;

rule "quiescent"
  writes = MAX_WRITES & reads = MAX_READS
  & (forall p : port_t do !port[p].pending end)
  & read_idle() & !scrub_req
  & (forall e : wq_t do !wq[e].busy end)
==>
begin
  if delivered != reads then
    error "read lost or duplicated";
  end;
  for w : word_t do
    for b : byte_t do
      if mem[w][b] != ref[w][b] & !ref_bad[w][b] then
        error "acknowledged write lost";
      end;
    end;
  end;
end;

-- RESET
ruleset bad0 : boolean do
  startstate "reset"
  begin
    undefine wq;
    undefine rq;
    undefine slot;
    undefine ret;
    undefine copy_fifo;
    undefine late_copy;
    undefine port;
    undefine scrub_mask;
    for e : wq_t do wq[e].busy := false; end;
    for r : rq_t do rq[r].busy := false; end;
    for s : slot_t do slot[s].busy := false; end;
    for p : port_t do port[p].pending := false; end;
    ret_count := 0;
    copy_fifo.valid := false;
    late_copy.valid := false;
    scrub_req := false;
    for w : word_t do
      mem_bad[w] := bad0 & w = 0;
      ref_taint[w] := bad0 & w = 0;
      for b : byte_t do
        mem[w][b] := 0;
        ref[w][b] := 0;
        ref_bad[w][b] := bad0 & w = 0;
      end;
    end;
    writes := 0;
    reads := 0;
    delivered := 0;
    ce_count := 0;
    phy_count := 0;
  end;
end;

invariant "one open entry per line"
  forall i : wq_t do forall j : wq_t do
    (i < j & wq[i].busy & wq[j].busy) -> (wq[i].picked | wq[j].picked)
  end end;

invariant "no idle entry"
  forall e : wq_t do
    (wq[e].busy & !wq[e].picked & entry_empty(e))
    -> (rmw_wanted(e) | wq[e].inflight)
  end;

invariant "slot cap per port"
  forall p : port_t do slots_of(p) <= 1 end;
