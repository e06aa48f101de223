-- SIZES AND LIMITS
const
  NWORD : 2;
  NBYTE : 2;
  NPORT : 2;
  NRQ : 2;
  NWQ : 2;
  NSLOT : 2;
  NFLIGHT : 2;
  MAX_WRITES : 2;
  MAX_READS : 2;
  COPY_WAIT : 4;

  -- Weakened rules, all false here.
  WEAK_COPY_NO_LOOKUP : false;   -- a waiting copy keeps its first CAM result
  WEAK_MERGE_PICKED : false;     -- merge into an entry whose WR is picked
  WEAK_JOIN_PICKED : false;      -- join an entry picked in the CAM or write cycle
  WEAK_NO_HOLD : false;          -- the pick ignores the out bit
  WEAK_NO_REST : false;          -- an entry just out of the pick takes a join or merge
  WEAK_NO_COMPARE : false;       -- the pick ignores a mask that readiness did not see
  WEAK_FILL_EARLY : false;       -- fill byte enables taken before the merge
  WEAK_WAR_SAME_CYCLE : false;   -- write ignores a read written in its cycle
  WEAK_NO_CAM_BYPASS : false;    -- CAM stage does not see the entry-write stage
  WEAK_JOIN_ONE_MASK : false;    -- a join adds only words the slot lacks, as demand

type
  word_t : 0..NWORD-1;
  byte_t : 0..NBYTE-1;
  port_t : 0..NPORT-1;
  rq_t : 0..NRQ-1;
  wq_t : 0..NWQ-1;
  slot_t : 0..NSLOT-1;
  ver_t : 0..MAX_WRITES;
  rq_ref_t : -1..NRQ-1;
  wq_ref_t : -1..NWQ-1;

  wmask_t : array [word_t] of boolean;
  bmask_t : array [word_t] of array [byte_t] of boolean;
  line_t : array [word_t] of array [byte_t] of ver_t;

  run_t : 0..3;

  rq_entry_t : record
    busy : boolean;
    mask : wmask_t;                 -- demand words from DRAM
    pred : wmask_t;                 -- predicted words, moved only where open
    checked : wmask_t;              -- mask that readiness was computed from
    rest : boolean;                 -- out of the last pick or written, takes no join
    written : boolean;              -- joined in the last cycle
    run : run_t;                    -- picks missed in a row to joins
    slot : slot_t;
  end;

  wq_entry_t : record
    busy : boolean;
    picked : boolean;
    valid : bmask_t;
    war : array [rq_t] of boolean;
    inflight : boolean;
    checked : wmask_t;              -- words that readiness was computed from
    checked_rmw : boolean;          -- and its kind
    rest : boolean;                 -- out of the last pick or written, takes no merge
    written : boolean;              -- merged or allocated in the last cycle
    run : run_t;                    -- picks missed in a row to merges
  end;

  slot_rec_t : record
    busy : boolean;
    mask : wmask_t;
    have : wmask_t;
    data : line_t;
    reader : array [port_t] of boolean;
    demand : array [port_t] of wmask_t;
    expect : line_t;
  end;

  -- read in the CAM stage (cycle 2) or the entry-write stage (cycle 3)
  seq_t : 0..MAX_READS;

  read_stage_t : record
    valid : boolean;
    port : port_t;
    seq : seq_t;                    -- acceptance order within the port
    demand : wmask_t;
    pred : wmask_t;                 -- predicted words outside the demand
    hit_rq : rq_ref_t;
    hit_wq : wq_ref_t;
    no_write : boolean;             -- CAM saw no write entry of the line
    join_picked : boolean;          -- hit_rq was picked in the CAM cycle
  end;

  write_stage_t : record
    valid : boolean;
    strb : bmask_t;
    hit : wq_ref_t;
  end;

  flight_t : record
    slot : slot_t;
    mask : wmask_t;
    data : line_t;
  end;

  fill_t : record
    valid : boolean;
    entry : wq_t;
    mask : wmask_t;
    data : line_t;
    enables : bmask_t;              -- only used with WEAK_FILL_EARLY
  end;

  copy_t : record
    valid : boolean;
    slot : slot_t;
    mask : wmask_t;
    data : line_t;
  end;

  late_copy_t : record
    valid : boolean;
    slot : slot_t;
    entry : wq_t;
    mask : wmask_t;
  end;

  parked_read_t : record
    seq : seq_t;
    demand : wmask_t;
  end;

  -- reads sent back to their port, oldest first
  parked_t : record
    valid : boolean;
    count : 0..2;
    read : array [0..1] of parked_read_t;
  end;

var
  mem : line_t;
  wb : array [wq_t] of line_t;      -- write buffer lines
  wq : array [wq_t] of wq_entry_t;
  rq : array [rq_t] of rq_entry_t;
  slot : array [slot_t] of slot_rec_t;

  -- pipeline registers
  rd2 : read_stage_t;
  rd3 : read_stage_t;
  wr2 : write_stage_t;
  wr3 : write_stage_t;
  drain : wq_ref_t;                 -- entry whose WR was picked last cycle
  flight : array [0..NFLIGHT-1] of flight_t;
  flight_count : 0..NFLIGHT;
  rmw : fill_t;                     -- RMW read in flight
  fill_wait : fill_t;               -- fill that lost the write port
  copy_fifo : copy_t;
  copy_age : 0..COPY_WAIT;
  late_copy : late_copy_t;
  parked : array [port_t] of parked_t;

  -- reference
  ref : line_t;
  writes : 0..MAX_WRITES;
  writes_taken : 0..MAX_WRITES;
  reads : 0..MAX_READS;
  delivered : 0..MAX_READS;
  accepted : array [port_t] of seq_t;
  inserted : array [port_t] of seq_t;
  finished : boolean;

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

function rmw_wanted(e : wq_t) : boolean;
begin
  return exists w : word_t do word_any(e, w) & !word_full(e, w) end;
end;

function words_of(v : bmask_t) : wmask_t;
var m : wmask_t;
begin
  for w : word_t do
    m[w] := exists b : byte_t do v[w][b] end;
  end;
  return m;
end;

function partial_of(v : bmask_t) : boolean;
begin
  return exists w : word_t do
    (exists b : byte_t do v[w][b] end) & !(forall b : byte_t do v[w][b] end)
  end;
end;

function mask_empty(m : wmask_t) : boolean;
begin
  return forall w : word_t do !m[w] end;
end;

function open_entry() : wq_ref_t;
begin
  for e : wq_t do
    if wq[e].busy & !wq[e].picked then return e; end;
  end;
  return -1;
end;

function unissued_read() : rq_ref_t;
begin
  for r : rq_t do
    if rq[r].busy then return r; end;
  end;
  return -1;
end;

function port_slots(p : port_t) : 0..NSLOT;
var n : 0..NSLOT;
begin
  n := 0;
  for s : slot_t do
    if slot[s].busy & slot[s].reader[p] then n := n + 1; end;
  end;
  return n;
end;

function pattern_strobe(pattern : 0..3) : bmask_t;
var strobe : 1..15; strb : bmask_t;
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
  return strb;
end;

procedure insert_order(p : port_t; seq : seq_t);
begin
  if seq != inserted[p] then error "reads of one port inserted out of order"; end;
  inserted[p] := inserted[p] + 1;
end;

procedure park(p : port_t; seq : seq_t; demand : wmask_t);
begin
  if !parked[p].valid then parked[p].count := 0; end;
  if parked[p].count = 2 then error "port park queue overflow"; end;
  if parked[p].count = 1 & parked[p].read[0].seq > seq then
    parked[p].read[1] := parked[p].read[0];
    parked[p].read[0].seq := seq;
    parked[p].read[0].demand := demand;
  else
    parked[p].read[parked[p].count].seq := seq;
    parked[p].read[parked[p].count].demand := demand;
  end;
  parked[p].count := parked[p].count + 1;
  parked[p].valid := true;
end;

procedure clear_rq(r : rq_t);
begin
  undefine rq[r];
  rq[r].busy := false;
end;

procedure clear_wq(e : wq_t);
begin
  undefine wq[e];
  undefine wb[e];
  wq[e].busy := false;
end;

procedure clear_read_stage(var st : read_stage_t);
begin
  undefine st;
  st.valid := false;
end;

procedure slot_write(s : slot_t; m : wmask_t; d : line_t);
begin
  if !slot[s].busy then error "data for a free slot"; end;
  for w : word_t do
    if m[w] then
      if !slot[s].mask[w] then error "word outside the slot mask"; end;
      if slot[s].have[w] then error "word written twice"; end;
      slot[s].have[w] := true;
      slot[s].data[w] := d[w];
    end;
  end;
end;

-- READ OFFER
-- 1 to 6 are new reads (port, then demand word 0, 1 or both), 7 and 8 replay the
-- parked read of port 0 or 1, and 9 is the new word-0 read of port 0 with word 1
-- predicted.
function read_offer(sel : 0..9) : 0..8;
begin
  if sel = 9 then return 1; end;
  return sel;
end;

function read_allowed(sel : 0..9) : boolean;
var c : 0..8;
begin
  c := read_offer(sel);
  if c = 0 then return true; end;
  if c <= 6 then
    return reads < MAX_READS & !parked[(c - 1) / 3].valid;
  end;
  return parked[c - 7].valid
         & !((rd2.valid & rd2.port = c - 7) | (rd3.valid & rd3.port = c - 7));
end;

-- CLOCK
-- Each firing is one controller cycle. The choices are this cycle's inputs: a
-- read offered to the CAM stage, a write offered to the CAM stage, the
-- scheduler's column pick (1 and 2 read entries, 7 and 8 the same with their
-- predicted words open, 3 and 4 writes, 5 and 6 RMW reads), and whether the
-- oldest DRAM read or the RMW read returns. The predictor adds a word only to a
-- new word-0 read of port 0, to keep the run short.
ruleset rd_sel : 0..9; wr_in : 0..4; pick_sel : 0..8; ret : boolean; fill_in : boolean do
  rule "cycle"
    !finished
    & (!ret | flight_count > 0)
    & (!fill_in | rmw.valid)
    & (wr_in = 0 | writes_taken < MAX_WRITES)
    & read_allowed(rd_sel)
  ==>
  var
    rd_in : 0..8;
    pr : boolean;
    pick : 0..6;
    po : boolean;
    p : port_t;
    e : wq_ref_t;
    r : rq_ref_t;
    s : -1..NSLOT-1;
    pick_rd : rq_ref_t;
    pick_wr : wq_ref_t;
    pick_words : wmask_t;
    pick_rmw : wq_ref_t;
    merge_entry : wq_ref_t;
    w3_alloc : wq_ref_t;
    rd_alloc : rq_ref_t;
    rd3_done : boolean;
    wr3_done : boolean;
    rd2_moves : boolean;
    wr2_moves : boolean;
    copy_mask : wmask_t;
    dram_mask : wmask_t;
    deliver_mask : wmask_t;
    pred_dram : wmask_t;
    partial : boolean;
    port_busy : boolean;
    stall : boolean;
    old_rq : array [rq_t] of rq_entry_t;
    old_wq : array [wq_t] of wq_entry_t;
    rd_out : array [rq_t] of boolean;
    rd_stale : array [rq_t] of boolean;
    wr_out : array [wq_t] of boolean;
    wr_stale : array [wq_t] of boolean;
    rd_joined : rq_ref_t;
    wr_wait : boolean;
    new_copy : copy_t;
    copy_written : boolean;
    strb : bmask_t;
    rec : flight_t;
    fill_waited : boolean;
    cam_rq : rq_ref_t;
    cam_wq : wq_ref_t;
    cam_no_write : boolean;
    rd3_was_valid : boolean;
    wr3_was_valid : boolean;
  begin
    rd_in := read_offer(rd_sel);
    pr := rd_sel = 9;
    if pick_sel >= 7 then
      pick := pick_sel - 6;
      po := true;
    else
      pick := pick_sel;
      po := false;
    end;
    old_rq := rq;
    old_wq := wq;
    fill_waited := fill_wait.valid;
    rd3_was_valid := rd3.valid;
    wr3_was_valid := wr3.valid;

    -- CAM against registered state
    cam_rq := unissued_read();
    cam_wq := open_entry();
    cam_no_write := forall i : wq_t do !wq[i].busy end;

    -- PICK EXCLUSION
    -- The entry that a request in an entry-write stage targets is out of this
    -- pick unless it rests, and an entry whose mask or kind moved since its
    -- readiness was registered is out until the readiness catches up.
    for q : rq_t do
      rd_out[q] := rd3.valid & rd3.hit_rq = q & rq[q].busy
                   & (WEAK_NO_REST | !rq[q].rest)
                   & !WEAK_NO_HOLD & !WEAK_JOIN_PICKED;
      rd_stale[q] := rq[q].busy & rq[q].mask != rq[q].checked & !WEAK_NO_COMPARE;
    end;
    for i : wq_t do
      wr_out[i] := wr3.valid & wr3.hit = i & wq[i].busy
                   & (WEAK_NO_REST | !wq[i].rest)
                   & !WEAK_NO_HOLD & !WEAK_MERGE_PICKED;
      wr_stale[i] := wq[i].busy
                     & (words_of(wq[i].valid) != wq[i].checked
                        | rmw_wanted(i) != wq[i].checked_rmw)
                     & !WEAK_NO_COMPARE;
    end;

    -- SCHEDULER PICK
    -- Write kind and words come from the readiness registers.
    pick_rd := -1;
    pick_wr := -1;
    pick_rmw := -1;
    if pick >= 1 & pick <= 2 then
      r := pick - 1;
      if !rq[r].busy | rd_out[r] | rd_stale[r] | copy_age = COPY_WAIT
         | flight_count = NFLIGHT then
        return;
      end;
      pick_rd := r;
    elsif pick >= 3 & pick <= 4 then
      e := pick - 3;
      if !wq[e].busy | wq[e].picked | wq[e].inflight | wr_out[e] | wr_stale[e]
         | wq[e].checked_rmw
         | (exists q : rq_t do wq[e].war[q] end)
         | mask_empty(wq[e].checked) then
        return;
      end;
      pick_wr := e;
      pick_words := wq[e].checked;
    elsif pick >= 5 then
      e := pick - 5;
      if !wq[e].busy | wq[e].picked | wq[e].inflight | wr_out[e] | wr_stale[e]
         | !wq[e].checked_rmw | rmw.valid | fill_wait.valid then
        return;
      end;
      pick_rmw := e;
    end;

    -- FILL ARRIVAL
    if fill_in then
      if !wq[rmw.entry].busy | !wq[rmw.entry].inflight then
        error "fill for an entry that is not waiting for one";
      end;
      fill_wait := rmw;
      if WEAK_FILL_EARLY then
        for w : word_t do
          for b : byte_t do
            fill_wait.enables[w][b] := rmw.mask[w] & !wq[rmw.entry].valid[w][b];
          end;
        end;
      else
        undefine fill_wait.enables;
      end;
      undefine rmw;
      rmw.valid := false;
    end;

    -- READ ENTRY-WRITE STAGE (cycle 3)
    -- Decided from registered state, ahead of this cycle's writes.
    rd3_done := false;
    rd_alloc := -1;
    rd_joined := -1;
    new_copy.valid := false;
    if rd3.valid then
      p := rd3.port;
      e := rd3.hit_wq;
      partial := false;
      stall := false;
      for w : word_t do
        deliver_mask[w] := rd3.demand[w];
        copy_mask[w] := false;
        dram_mask[w] := rd3.demand[w];
        if e != -1 & rd3.demand[w] then
          if !wq[e].busy then
            -- the entry left after the CAM stage
            stall := true;
          elsif word_any(e, w) & !word_full(e, w) then
            partial := true;
          elsif word_full(e, w) then
            copy_mask[w] := true;
            dram_mask[w] := false;
          end;
        end;
      end;

      -- Predicted words: forwarded when fully written, dropped when written in
      -- part, and dropped when no demand word goes to DRAM.
      for w : word_t do
        pred_dram[w] := false;
        if rd3.pred[w] then
          if e != -1 & !wq[e].busy then
            stall := true;
          elsif e != -1 & word_full(e, w) then
            deliver_mask[w] := true;
            copy_mask[w] := true;
          elsif e != -1 & word_any(e, w) then
            deliver_mask[w] := false;
          elsif !mask_empty(dram_mask) then
            deliver_mask[w] := true;
            pred_dram[w] := true;
          end;
        end;
      end;

      -- the drain owns the write buffer read port in the cycle after a WR
      port_busy := drain != -1 | (copy_fifo.valid & ret) | late_copy.valid;
      if !mask_empty(copy_mask) & port_busy then
        stall := true;
      end;
      if port_slots(p) > 0 then
        stall := true;
      end;

      r := rd3.hit_rq;
      if partial then
        -- Waits at its port until the fill completes. A younger read of the
        -- same port in the CAM stage goes back with it to keep AR order.
        park(p, rd3.seq, rd3.demand);
        if rd2.valid & rd2.port = p then
          park(p, rd2.seq, rd2.demand);
          clear_read_stage(rd2);
        end;
        rd3_done := true;
      elsif !stall & r != -1 & rd3.no_write & mask_empty(copy_mask)
            & rq[r].busy & (WEAK_NO_REST | !rq[r].rest)
            & (WEAK_JOIN_PICKED | !rd3.join_picked) then
        -- coalesce: demand words join the demand mask and predicted words the
        -- predicted mask, and a demand word that the entry only predicted
        -- becomes a demand word
        s := rq[r].slot;
        for w : word_t do
          if slot[s].mask[w] then
            if slot[s].expect[w] != ref[w] then
              error "coalesced read sees a different line";
            end;
          end;
        end;
        for w : word_t do
          if rd3.demand[w] then
            if !slot[s].mask[w] then
              rq[r].mask[w] := true;
              slot[s].mask[w] := true;
              slot[s].expect[w] := ref[w];
            elsif rq[r].pred[w] & !WEAK_JOIN_ONE_MASK then
              rq[r].pred[w] := false;
              rq[r].mask[w] := true;
            end;
          elsif rd3.pred[w] & !slot[s].mask[w] then
            if WEAK_JOIN_ONE_MASK then
              rq[r].mask[w] := true;
            else
              rq[r].pred[w] := true;
            end;
            slot[s].mask[w] := true;
            slot[s].expect[w] := ref[w];
          end;
        end;
        rd_joined := r;
        slot[s].reader[p] := true;
        slot[s].demand[p] := rd3.demand;
        insert_order(p, rd3.seq);
        rd3_done := true;
      elsif !stall then
        s := -1;
        for i : slot_t do
          if !slot[i].busy & s = -1 then s := i; end;
        end;
        for q : rq_t do
          if !rq[q].busy & rd_alloc = -1 then rd_alloc := q; end;
        end;
        if s = -1 | (!mask_empty(dram_mask) & rd_alloc = -1) then
          stall := true;
          rd_alloc := -1;
        else
          slot[s].busy := true;
          slot[s].mask := deliver_mask;
          for w : word_t do
            slot[s].have[w] := false;
            for b : byte_t do slot[s].data[w][b] := 0; end;
          end;
          for w : word_t do
            if deliver_mask[w] then
              slot[s].expect[w] := ref[w];
            else
              undefine slot[s].expect[w];
            end;
          end;
          for q : port_t do
            slot[s].reader[q] := q = p;
            if q = p then
              slot[s].demand[q] := rd3.demand;
            else
              undefine slot[s].demand[q];
            end;
          end;
          if !mask_empty(dram_mask) then
            rq[rd_alloc].busy := true;
            rq[rd_alloc].mask := dram_mask;
            rq[rd_alloc].pred := pred_dram;
            rq[rd_alloc].checked := dram_mask;
            rq[rd_alloc].slot := s;
          else
            rd_alloc := -1;
          end;
          if !mask_empty(copy_mask) then
            new_copy.valid := true;
            new_copy.slot := s;
            new_copy.mask := copy_mask;
            for w : word_t do
              for b : byte_t do
                if copy_mask[w] then
                  new_copy.data[w][b] := wb[e][w][b];
                else
                  new_copy.data[w][b] := 0;
                end;
              end;
            end;
          end;
          insert_order(p, rd3.seq);
          rd3_done := true;
        end;
      end;

      -- Only with WEAK_COPY_NO_LOOKUP: the read is written now and its copy
      -- waits with the entry number it found.
      if WEAK_COPY_NO_LOOKUP & !rd3_done & !partial & !mask_empty(copy_mask)
         & port_busy & port_slots(p) = 0 & !late_copy.valid & wq[e].busy then
        s := -1;
        for i : slot_t do
          if !slot[i].busy & s = -1 then s := i; end;
        end;
        for q : rq_t do
          if !rq[q].busy & rd_alloc = -1 then rd_alloc := q; end;
        end;
        if s != -1 & (mask_empty(dram_mask) | rd_alloc != -1) then
          slot[s].busy := true;
          slot[s].mask := deliver_mask;
          for w : word_t do
            slot[s].have[w] := false;
            for b : byte_t do slot[s].data[w][b] := 0; end;
          end;
          for w : word_t do
            if deliver_mask[w] then
              slot[s].expect[w] := ref[w];
            else
              undefine slot[s].expect[w];
            end;
          end;
          for q : port_t do
            slot[s].reader[q] := q = p;
            if q = p then
              slot[s].demand[q] := rd3.demand;
            else
              undefine slot[s].demand[q];
            end;
          end;
          if !mask_empty(dram_mask) then
            rq[rd_alloc].busy := true;
            rq[rd_alloc].mask := dram_mask;
            rq[rd_alloc].pred := pred_dram;
            rq[rd_alloc].checked := dram_mask;
            rq[rd_alloc].slot := s;
          else
            rd_alloc := -1;
          end;
          late_copy.valid := true;
          late_copy.slot := s;
          late_copy.entry := e;
          late_copy.mask := copy_mask;
          insert_order(p, rd3.seq);
          rd3_done := true;
        else
          rd_alloc := -1;
        end;
      end;
    end;

    -- WRITE ENTRY-WRITE STAGE (cycle 3)
    wr3_done := false;
    merge_entry := -1;
    w3_alloc := -1;
    if wr3.valid & !fill_waited then
      e := wr3.hit;
      wr_wait := false;
      if e != -1 then
        if !wq[e].busy | (wq[e].picked & !WEAK_MERGE_PICKED) then
          e := -1;
        elsif wq[e].rest & !WEAK_NO_REST then
          -- waits rather than open a second entry of the line
          wr_wait := true;
        end;
      end;
      if e = -1 then
        -- no open entry, allocate one
        for i : wq_t do
          if !wq[i].busy & w3_alloc = -1 then w3_alloc := i; end;
        end;
        if w3_alloc != -1 then
          wq[w3_alloc].busy := true;
          wq[w3_alloc].picked := false;
          wq[w3_alloc].inflight := false;
          for w : word_t do
            for b : byte_t do
              wq[w3_alloc].valid[w][b] := false;
              wb[w3_alloc][w][b] := 0;
            end;
          end;
          for q : rq_t do wq[w3_alloc].war[q] := false; end;
          e := w3_alloc;
        end;
      end;
      if e != -1 & !wr_wait then
        merge_entry := e;
        writes := writes + 1;
        for w : word_t do
          for b : byte_t do
            if wr3.strb[w][b] then
              wq[e].valid[w][b] := true;
              wb[e][w][b] := writes;
              ref[w][b] := writes;
            end;
          end;
        end;

        -- WAR against every read already written, and one written this cycle
        for q : rq_t do
          if old_rq[q].busy then wq[e].war[q] := true; end;
          if q = rd_alloc & !WEAK_WAR_SAME_CYCLE then wq[e].war[q] := true; end;
        end;
        wr3_done := true;
      end;
    end;

    -- WRITE BUFFER WRITE PORT
    -- A merge takes the port, so a fill arriving with it waits a cycle and
    -- blocks the next merge.
    if fill_wait.valid & (merge_entry = -1 | fill_waited) then
      e := fill_wait.entry;
      for w : word_t do
        for b : byte_t do
          if fill_wait.mask[w] then
            if WEAK_FILL_EARLY then
              if fill_wait.enables[w][b] then
                wq[e].valid[w][b] := true;
                wb[e][w][b] := fill_wait.data[w][b];
              end;
            elsif !wq[e].valid[w][b] then
              wq[e].valid[w][b] := true;
              wb[e][w][b] := fill_wait.data[w][b];
            end;
          end;
        end;
      end;
      wq[e].inflight := false;
      undefine fill_wait;
      fill_wait.valid := false;
    end;

    -- COLUMN COMMANDS
    -- DRAM is read and written in command order, and the drain carries the
    -- buffer contents including this cycle's merge.
    if pick_rd != -1 then
      r := pick_rd;
      if rq[r].mask != old_rq[r].checked then
        error "read burst mask differs from the entry mask";
      end;
      rec.slot := rq[r].slot;
      rec.mask := rq[r].mask;

      -- Predicted words that are not open are dropped and leave the slot
      s := rq[r].slot;
      for w : word_t do
        if rq[r].pred[w] then
          if po then
            rec.mask[w] := true;
          else
            for q : port_t do
              if slot[s].reader[q] & slot[s].demand[q][w] then
                error "demand word dropped with the predicted words";
              end;
            end;
            slot[s].mask[w] := false;
            undefine slot[s].expect[w];
          end;
        end;
      end;
      for w : word_t do
        for b : byte_t do
          if rec.mask[w] then rec.data[w][b] := mem[w][b]; else rec.data[w][b] := 0; end;
        end;
      end;
      flight[flight_count] := rec;
      flight_count := flight_count + 1;
      clear_rq(r);
      for i : wq_t do
        if wq[i].busy then wq[i].war[r] := false; end;
      end;
    end;
    for i : wq_t do
      if (pick_wr = i | pick_rmw = i)
         & (words_of(wq[i].valid) != old_wq[i].checked
            | rmw_wanted(i) != old_wq[i].checked_rmw) then
        error "write burst mask or kind differs from the entry";
      end;
    end;
    if pick_wr != -1 then
      e := pick_wr;
      for w : word_t do
        if pick_words[w] then
          if !word_full(e, w) then error "partial word written to DRAM"; end;
          mem[w] := wb[e][w];
        end;
      end;
      wq[e].picked := true;
    end;
    if pick_rmw != -1 then
      e := pick_rmw;
      rmw.valid := true;
      rmw.entry := e;
      for w : word_t do
        rmw.mask[w] := word_any(e, w) & !word_full(e, w);
        for b : byte_t do
          if rmw.mask[w] then rmw.data[w][b] := mem[w][b]; else rmw.data[w][b] := 0; end;
        end;
      end;
      undefine rmw.enables;
      wq[e].inflight := true;
    end;

    -- drain of last cycle's WR frees its entry
    if drain != -1 then
      if wq[drain].inflight then error "entry freed with its fill outstanding"; end;
      clear_wq(drain);
    end;
    drain := pick_wr;

    -- READ BUFFER WRITE PORT
    -- DRAM returns win, and a copy that has waited stops read column commands.
    copy_written := false;
    if ret then
      rec := flight[0];
      for i : 0..NFLIGHT-1 do
        if i < NFLIGHT - 1 then flight[i] := flight[i + 1]; end;
      end;
      undefine flight[NFLIGHT - 1];
      flight_count := flight_count - 1;
      slot_write(rec.slot, rec.mask, rec.data);
    elsif copy_fifo.valid then
      slot_write(copy_fifo.slot, copy_fifo.mask, copy_fifo.data);
      undefine copy_fifo;
      copy_fifo.valid := false;
      copy_written := true;
    end;
    if copy_fifo.valid then
      if copy_age < COPY_WAIT then copy_age := copy_age + 1; end;
    else
      copy_age := 0;
    end;
    if new_copy.valid then
      if copy_fifo.valid then error "copy FIFO overflow"; end;
      copy_fifo := new_copy;
      copy_age := 0;
    elsif late_copy.valid & !copy_fifo.valid & drain = -1 & !copy_written then
      copy_fifo.valid := true;
      copy_fifo.slot := late_copy.slot;
      copy_fifo.mask := late_copy.mask;
      for w : word_t do
        for b : byte_t do
          if late_copy.mask[w] & wq[late_copy.entry].busy then
            copy_fifo.data[w][b] := wb[late_copy.entry][w][b];
          else
            copy_fifo.data[w][b] := 0;
          end;
        end;
      end;
      undefine late_copy;
      late_copy.valid := false;
      copy_age := 0;
    end;

    -- DELIVERY
    -- Every delivered word must be correct, predicted ones included.
    for i : slot_t do
      if slot[i].busy & forall w : word_t do slot[i].have[w] = slot[i].mask[w] end then
        for w : word_t do
          if slot[i].mask[w] then
            for b : byte_t do
              if slot[i].data[w][b] != slot[i].expect[w][b] then
                error "read returned stale or foreign data";
              end;
            end;
          end;
        end;
        for q : port_t do
          if slot[i].reader[q] then
            for w : word_t do
              if slot[i].demand[q][w] & !slot[i].mask[w] then
                error "demand word not delivered";
              end;
            end;
            delivered := delivered + 1;
          end;
        end;
        undefine slot[i];
        slot[i].busy := false;
      end;
    end;

    -- READINESS AND REST REGISTERS
    -- Readiness is registered from this cycle's mask, and a new read entry
    -- has it from its lookup. A joined or merged entry rests for two cycles
    -- whether or not its mask moved, and a new write entry too. Every compare
    -- miss of a read follows a join, but a write can also miss after a fill,
    -- which does not count towards the run.
    for q : rq_t do
      if rq[q].busy then
        if q = rd_alloc then
          rq[q].rest := true;
          rq[q].written := false;
          rq[q].run := 0;
        else
          rq[q].checked := old_rq[q].mask;
          rq[q].rest := rd_out[q] | rd_stale[q] | q = rd_joined | old_rq[q].written;
          rq[q].written := q = rd_joined;
          if !(rd_out[q] | rd_stale[q]) then
            rq[q].run := 0;
          else
            rq[q].run := rq[q].run + 1;
          end;
        end;
      end;
    end;
    for i : wq_t do
      if wq[i].busy then
        if !old_wq[i].busy then
          for w : word_t do wq[i].checked[w] := false; end;
          wq[i].checked_rmw := false;
          wq[i].rest := true;
          wq[i].run := 0;
        else
          wq[i].checked := words_of(old_wq[i].valid);
          wq[i].checked_rmw := partial_of(old_wq[i].valid);
          wq[i].rest := wr_out[i] | wr_stale[i] | merge_entry = i | old_wq[i].written;
          if !(wr_out[i] | wr_stale[i]) then
            wq[i].run := 0;
          elsif wr_out[i] | old_wq[i].written then
            wq[i].run := wq[i].run + 1;
          end;
        end;
        wq[i].written := merge_entry = i;
      end;
    end;

    -- CAM STAGE RESULTS
    if w3_alloc != -1 & !WEAK_NO_CAM_BYPASS then
      cam_wq := w3_alloc;
      cam_no_write := false;
    end;

    -- ADVANCE THE PIPELINES
    -- A read that waits in the entry-write stage looks its line up again.
    if rd3_done then
      clear_read_stage(rd3);
    elsif rd3.valid & !WEAK_COPY_NO_LOOKUP then
      rd3.hit_rq := cam_rq;
      rd3.hit_wq := cam_wq;
      rd3.no_write := cam_no_write;
      rd3.join_picked := cam_rq != -1 & pick_rd = cam_rq;
    end;
    if rd2.valid & (!rd3_was_valid | rd3_done) then
      rd3 := rd2;
      rd3.hit_rq := cam_rq;
      rd3.hit_wq := cam_wq;
      rd3.no_write := cam_no_write;
      rd3.join_picked := cam_rq != -1 & pick_rd = cam_rq;
      clear_read_stage(rd2);
    end;

    if wr3_done then
      undefine wr3;
      wr3.valid := false;
    elsif wr3.valid then
      wr3.hit := cam_wq;
    end;
    if wr2.valid & (!wr3_was_valid | wr3_done) then
      wr3 := wr2;
      wr3.hit := cam_wq;
      undefine wr2;
      wr2.valid := false;
    end;

    -- NEW REQUESTS
    -- A request offered to a stage that is still full is not taken.
    if rd_in != 0 & !rd2.valid
       & (rd_in > 6 | !parked[(rd_in - 1) / 3].valid) then
      rd2.valid := true;
      undefine rd2.hit_rq;
      undefine rd2.hit_wq;
      undefine rd2.no_write;
      undefine rd2.join_picked;
      if rd_in <= 6 then
        p := (rd_in - 1) / 3;
        rd2.port := p;
        rd2.seq := accepted[p];
        accepted[p] := accepted[p] + 1;
        rd2.demand[0] := ((rd_in - 1) % 3) != 1;
        rd2.demand[1] := ((rd_in - 1) % 3) != 0;
        reads := reads + 1;
      else
        p := rd_in - 7;
        rd2.port := p;
        rd2.seq := parked[p].read[0].seq;
        rd2.demand := parked[p].read[0].demand;
        parked[p].read[0] := parked[p].read[1];
        undefine parked[p].read[1];
        parked[p].count := parked[p].count - 1;
        parked[p].valid := parked[p].count > 0;
        if !parked[p].valid then
          undefine parked[p];
          parked[p].valid := false;
        end;
      end;

      -- a replayed read looks the predictor up again
      for w : word_t do rd2.pred[w] := pr & !rd2.demand[w]; end;
    end;
    if wr_in != 0 & !wr2.valid then
      wr2.valid := true;
      wr2.strb := pattern_strobe(wr_in - 1);
      writes_taken := writes_taken + 1;
      undefine wr2.hit;
    end;
  end;
end;

rule "finish"
  !finished & reads = MAX_READS & writes = MAX_WRITES
  & !rd2.valid & !rd3.valid & !wr2.valid & !wr3.valid
  & (forall p : port_t do !parked[p].valid end)
  & (forall r : rq_t do !rq[r].busy end)
  & (forall e : wq_t do !wq[e].busy end)
  & (forall s : slot_t do !slot[s].busy end)
  & flight_count = 0 & !copy_fifo.valid & !late_copy.valid
  & !rmw.valid & !fill_wait.valid & drain = -1
==>
begin
  if delivered != reads then error "read lost or duplicated"; end;
  if mem != ref then error "acknowledged write lost"; end;
  finished := true;
end;

rule "restart"
  finished
==>
begin
  finished := false;
end;

startstate "reset"
begin
  undefine wb;
  undefine wq;
  undefine rq;
  undefine slot;
  undefine flight;
  undefine rmw;
  undefine fill_wait;
  undefine copy_fifo;
  undefine late_copy;
  undefine parked;
  undefine rd2;
  undefine rd3;
  undefine wr2;
  undefine wr3;
  for e : wq_t do wq[e].busy := false; end;
  for r : rq_t do rq[r].busy := false; end;
  for s : slot_t do slot[s].busy := false; end;
  for p : port_t do
    parked[p].valid := false;
    accepted[p] := 0;
    inserted[p] := 0;
  end;
  rd2.valid := false;
  rd3.valid := false;
  wr2.valid := false;
  wr3.valid := false;
  drain := -1;
  flight_count := 0;
  rmw.valid := false;
  fill_wait.valid := false;
  copy_fifo.valid := false;
  copy_age := 0;
  late_copy.valid := false;
  for w : word_t do
    for b : byte_t do
      mem[w][b] := 0;
      ref[w][b] := 0;
    end;
  end;
  writes := 0;
  writes_taken := 0;
  reads := 0;
  delivered := 0;
  finished := false;
end;

invariant "one open entry per line"
  forall i : wq_t do forall j : wq_t do
    (i < j & wq[i].busy & wq[j].busy) -> (wq[i].picked | wq[j].picked)
  end end;

invariant "no entry out of three picks in a row"
  (forall r : rq_t do rq[r].busy -> rq[r].run <= 2 end)
  & (forall e : wq_t do wq[e].busy -> wq[e].run <= 2 end);
