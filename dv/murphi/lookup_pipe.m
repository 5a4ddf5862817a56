const
  ROWS: 4;
  AD_WRITE_DELAY: 4;
  SEARCH_TO_AD_READ: 3;
  STEPS: 7;                 -- script length, step STEPS means done
  NAIVE_AD_DELAY: false;    -- AD and hit writes trail the bank write by SEARCH_TO_AD_READ
  NAIVE_HIT_ORDER: false;   -- a lookup's hit set lands before a same-cycle hit op
  NAIVE_HIT_COPY: false;    -- the hit bit is copied at the move instead of merged at retirement
  NAIVE_SCRUB_FIX: false;   -- the scrub reads a shadow word and writes it back itself

type
  slot_t: 0..ROWS-1;
  step_t: 0..STEPS;
  delay_t: 1..AD_WRITE_DELAY;
  stage_t: 1..SEARCH_TO_AD_READ;
  lookup_key_t: 0..2;
  input_t: 0..3;            -- 3 is an idle cycle

  -- q lies inside a, a inside b, so table order must keep q, a, b.
  -- q matches key 0, a keys 0 and 1, b every key.
  route_t: enum {ROUTE_Q, ROUTE_A, ROUTE_B};
  sop_t: enum {SOP_MOVE, SOP_WRITE, SOP_INVALIDATE, SOP_REFRESH, SOP_SHADOW_FIX};
  hit_op_t: enum {HIT_NONE, HIT_MERGE, HIT_COPY, HIT_CLEAR};
  writer_action_t: enum {WR_IDLE, WR_COMMAND, WR_SCRUB};

  row_t: record
    valid: boolean;
    route: route_t;
  end;

  word_t: record
    valid: boolean;
    route: route_t;
    flip: boolean;
  end;

  op_t: record
    op: sop_t;
    dst: slot_t;
    src: slot_t;
    commit: boolean;
    hit_op: hit_op_t;
    hit_dst: slot_t;
    hit_src: slot_t;
  end;

  lookup_t: record
    valid: boolean;
    slot: slot_t;
    expect: route_t;
  end;

  delayed_t: record
    valid: boolean;
    ad_en: boolean;
    slot: slot_t;
    ad: route_t;
    hit_op: hit_op_t;
    hit_dst: slot_t;
    hit_src: slot_t;
  end;

  scrub_req_t: record
    pending: boolean;
    op: sop_t;
    slot: slot_t;
  end;

  scrub_hold_t: record
    valid: boolean;
    slot: slot_t;
    data_valid: boolean;
    data_route: route_t;
  end;

var
  -- ARRAY AND WRITER
  bank: array[slot_t] of row_t;
  shadow: array[slot_t] of word_t;
  ad: array[slot_t] of route_t;
  hit: array[slot_t] of boolean;
  step: step_t;
  delayed: array[delay_t] of delayed_t;   -- index: cycles since the bank write

  -- LOOKUPS
  stage: array[stage_t] of lookup_t;      -- index: cycles since the search

  -- SCRUB AND FAULTS
  scrub_req: scrub_req_t;
  scrub_hold: scrub_hold_t;
  flips: 0..1;
  refreshes: 0..1;

  -- REFERENCE
  present_q: boolean;
  won: array[route_t] of boolean;

-- ROUTES

function matches(r: route_t; k: lookup_key_t): boolean;
begin
  if r = ROUTE_Q then
    return k = 0;
  elsif r = ROUTE_A then
    return k <= 1;
  end;
  return true;
end;

function answer(k: lookup_key_t): route_t;
begin
  if k = 0 & present_q then
    return ROUTE_Q;
  elsif k <= 1 then
    return ROUTE_A;
  end;
  return ROUTE_B;
end;

-- COMMAND SCRIPT
-- Insert q above a and b, then delete it and ripple the hole back to the pool.
-- Rows 0 and 1 start with a and b, rows 2 and 3 are the pool.

procedure set_hit(var o: op_t; h: hit_op_t; dst: slot_t; src: slot_t);
begin
  o.hit_op := h;
  o.hit_dst := dst;
  if h = HIT_MERGE | h = HIT_COPY then
    o.hit_src := src;
  end;
end;

function script(n: step_t): op_t;
var o: op_t;
begin
  undefine o;
  o.commit := false;
  o.hit_op := HIT_NONE;

  if n = 0 then
    o.op := SOP_MOVE;
    o.src := 1;
    o.dst := 2;
    if NAIVE_HIT_COPY then
      set_hit(o, HIT_COPY, 2, 1);
    else
      set_hit(o, HIT_CLEAR, 2, 2);
    end;
  elsif n = 1 then
    o.op := SOP_MOVE;
    o.src := 0;
    o.dst := 1;
    if NAIVE_HIT_COPY then
      set_hit(o, HIT_COPY, 1, 0);
    else
      set_hit(o, HIT_MERGE, 2, 1);
    end;
  elsif n = 2 then
    o.op := SOP_WRITE;
    o.dst := 0;
    o.commit := true;
    if NAIVE_HIT_COPY then
      set_hit(o, HIT_CLEAR, 0, 0);
    else
      set_hit(o, HIT_MERGE, 1, 0);
    end;
  elsif n = 3 then
    o.op := SOP_INVALIDATE;
    o.dst := 0;
    o.commit := true;
    set_hit(o, HIT_CLEAR, 0, 0);
  elsif n = 4 then
    o.op := SOP_MOVE;
    o.src := 1;
    o.dst := 0;
    if NAIVE_HIT_COPY then
      set_hit(o, HIT_COPY, 0, 1);
    else
      set_hit(o, HIT_CLEAR, 0, 0);
    end;
  elsif n = 5 then
    o.op := SOP_MOVE;
    o.src := 2;
    o.dst := 1;
    if NAIVE_HIT_COPY then
      set_hit(o, HIT_COPY, 1, 2);
    else
      set_hit(o, HIT_MERGE, 0, 1);
    end;
  else
    o.op := SOP_INVALIDATE;
    o.dst := 2;
    if NAIVE_HIT_COPY then
      set_hit(o, HIT_CLEAR, 2, 2);
    else
      set_hit(o, HIT_MERGE, 1, 2);
    end;
  end;
  return o;
end;

-- HIT BITS

procedure apply_hit_op(d: delayed_t);
begin
  if d.hit_op = HIT_MERGE then
    hit[d.hit_dst] := hit[d.hit_dst] | hit[d.hit_src];
    hit[d.hit_src] := false;
  elsif d.hit_op = HIT_COPY then
    hit[d.hit_dst] := hit[d.hit_src];
  elsif d.hit_op = HIT_CLEAR then
    hit[d.hit_dst] := false;
  end;
end;

function write_delay(): delay_t;
begin
  if NAIVE_AD_DELAY then
    return SEARCH_TO_AD_READ;
  end;
  return AD_WRITE_DELAY;
end;

-- WRITER
-- Bank and shadow change at the end of the op's cycle. The AD word and the
-- hit op enter the delay line and land write_delay() cycles later.

procedure execute(o: op_t; var d: delayed_t);
var data_valid: boolean; data_route: route_t;
begin
  undefine d;
  d.valid := true;
  d.ad_en := false;
  d.hit_op := o.hit_op;
  if o.hit_op != HIT_NONE then
    d.hit_dst := o.hit_dst;
    if o.hit_op = HIT_MERGE | o.hit_op = HIT_COPY then
      d.hit_src := o.hit_src;
    end;
  end;

  if o.op = SOP_MOVE | o.op = SOP_REFRESH then
    -- read the shadow now, corrected
    if o.op = SOP_MOVE then
      data_valid := shadow[o.src].valid;
      assert data_valid "move from an empty slot";
      data_route := shadow[o.src].route;
    else
      data_valid := shadow[o.dst].valid;
      if data_valid then
        data_route := shadow[o.dst].route;
      end;
    end;
    bank[o.dst].valid := data_valid;
    shadow[o.dst].valid := data_valid;
    shadow[o.dst].flip := false;
    if data_valid then
      bank[o.dst].route := data_route;
      shadow[o.dst].route := data_route;
      d.ad_en := true;
      d.slot := o.dst;
      d.ad := data_route;
    else
      undefine bank[o.dst].route;
      undefine shadow[o.dst].route;
    end;

  elsif o.op = SOP_WRITE then
    bank[o.dst].valid := true;
    bank[o.dst].route := ROUTE_Q;
    shadow[o.dst].valid := true;
    shadow[o.dst].route := ROUTE_Q;
    shadow[o.dst].flip := false;
    d.ad_en := true;
    d.slot := o.dst;
    d.ad := ROUTE_Q;

  elsif o.op = SOP_INVALIDATE then
    bank[o.dst].valid := false;
    undefine bank[o.dst].route;
    shadow[o.dst].valid := false;
    undefine shadow[o.dst].route;
    shadow[o.dst].flip := false;

  else
    shadow[o.dst].flip := false;
  end;
end;

-- ONE CLOCK CYCLE

ruleset key: input_t; action: writer_action_t do
  rule "cycle"
    (action != WR_COMMAND | step < STEPS) & (action != WR_SCRUB | scrub_req.pending)
  ==>
  var d: delayed_t; o: op_t; win: slot_t; found: boolean; data: route_t; fresh: lookup_t;
  begin
    -- delayed AD write and hit op
    d := delayed[write_delay()];
    if d.valid then
      if d.ad_en then
        ad[d.slot] := d.ad;
      end;
      if !NAIVE_HIT_ORDER then
        apply_hit_op(d);
      end;
    end;

    -- AD read and hit set, the RAM bypass gives the word written this cycle
    if stage[SEARCH_TO_AD_READ].valid then
      cover "hit set meets a merge on its slot"
        d.valid & d.hit_op = HIT_MERGE & d.hit_src = stage[SEARCH_TO_AD_READ].slot;
      cover "hit set meets a clear on its slot"
        d.valid & d.hit_op = HIT_CLEAR & d.hit_dst = stage[SEARCH_TO_AD_READ].slot;
      cover "AD read meets the write of its slot"
        d.valid & d.ad_en & d.slot = stage[SEARCH_TO_AD_READ].slot;
      data := ad[stage[SEARCH_TO_AD_READ].slot];
      if data != stage[SEARCH_TO_AD_READ].expect then
        error "next hop from neither table state";
      end;
      hit[stage[SEARCH_TO_AD_READ].slot] := true;
    end;
    if d.valid & NAIVE_HIT_ORDER then
      apply_hit_op(d);
    end;

    -- search sees the rows as they were at the start of the cycle
    undefine fresh;
    fresh.valid := false;
    if key != 3 then
      found := false;
      for s: slot_t do
        if !found & bank[s].valid then
          if matches(bank[s].route, key) then
            found := true;
            win := s;
          end;
        end;
      end;
      assert found "lookup missed";
      if bank[win].route != answer(key) then
        error "search answered from an intermediate table";
      end;
      fresh.valid := true;
      fresh.slot := win;
      fresh.expect := answer(key);
      won[answer(key)] := true;
    end;

    -- pipe advance
    for i := SEARCH_TO_AD_READ to 2 by -1 do
      stage[i] := stage[i - 1];
    end;
    stage[1] := fresh;
    for i := AD_WRITE_DELAY to 2 by -1 do
      delayed[i] := delayed[i - 1];
    end;
    undefine delayed[1];
    delayed[1].valid := false;

    -- writer
    if action = WR_COMMAND then
      o := script(step);
      execute(o, d);
      delayed[1] := d;
      cover "lookup searches in the commit cycle" o.commit & key != 3;
      if o.commit then
        present_q := o.op = SOP_WRITE;
      end;
      step := step + 1;
    elsif action = WR_SCRUB then
      cover "refresh between two moves" scrub_req.op = SOP_REFRESH & step >= 1 & step <= 5;
      cover "shadow fix after a move rewrote its word"
        scrub_req.op = SOP_SHADOW_FIX & !shadow[scrub_req.slot].flip;
      undefine o;
      o.op := scrub_req.op;
      o.dst := scrub_req.slot;
      o.hit_op := HIT_NONE;
      o.commit := false;
      execute(o, d);
      if d.ad_en then
        delayed[1] := d;
      end;
      scrub_req.pending := false;
      undefine scrub_req.op;
      undefine scrub_req.slot;
    end;
  end;
end;

-- SCRUB

ruleset s: slot_t do
  rule "scrub asks for refresh"
    refreshes > 0 & !scrub_req.pending
  ==>
  begin
    refreshes := 0;
    scrub_req.pending := true;
    scrub_req.op := SOP_REFRESH;
    scrub_req.slot := s;
  end;

  rule "scrub asks for shadow fix"
    !NAIVE_SCRUB_FIX & !scrub_req.pending & shadow[s].flip
  ==>
  begin
    scrub_req.pending := true;
    scrub_req.op := SOP_SHADOW_FIX;
    scrub_req.slot := s;
  end;

  rule "scrub reads a flipped word"
    NAIVE_SCRUB_FIX & !scrub_hold.valid & shadow[s].flip
  ==>
  begin
    scrub_hold.valid := true;
    scrub_hold.slot := s;
    scrub_hold.data_valid := shadow[s].valid;
    if shadow[s].valid then
      scrub_hold.data_route := shadow[s].route;
    end;
  end;

  rule "shadow bit flips"
    flips > 0 & shadow[s].valid
  ==>
  begin
    shadow[s].flip := true;
    flips := 0;
  end;
end;

rule "scrub writes back"
  NAIVE_SCRUB_FIX & scrub_hold.valid
==>
begin
  shadow[scrub_hold.slot].valid := scrub_hold.data_valid;
  if scrub_hold.data_valid then
    shadow[scrub_hold.slot].route := scrub_hold.data_route;
  else
    undefine shadow[scrub_hold.slot].route;
  end;
  shadow[scrub_hold.slot].flip := false;
  undefine scrub_hold;
  scrub_hold.valid := false;
end;

-- START

startstate "a and b above the pool"
begin
  undefine bank;
  undefine shadow;
  undefine ad;
  for s: slot_t do
    bank[s].valid := false;
    shadow[s].valid := false;
    shadow[s].flip := false;
    hit[s] := false;
  end;
  bank[0].valid := true;
  bank[0].route := ROUTE_A;
  bank[1].valid := true;
  bank[1].route := ROUTE_B;
  shadow[0].valid := true;
  shadow[0].route := ROUTE_A;
  shadow[1].valid := true;
  shadow[1].route := ROUTE_B;
  ad[0] := ROUTE_A;
  ad[1] := ROUTE_B;
  step := 0;
  undefine delayed;
  for i: delay_t do
    delayed[i].valid := false;
  end;
  undefine stage;
  for i: stage_t do
    stage[i].valid := false;
  end;
  undefine scrub_req;
  scrub_req.pending := false;
  undefine scrub_hold;
  scrub_hold.valid := false;
  flips := 1;
  refreshes := 1;
  present_q := false;
  for r: route_t do
    won[r] := false;
  end;
end;

-- PROPERTIES

invariant "shadow equals bank"
  forall s: slot_t do
    shadow[s].valid = bank[s].valid
    & (bank[s].valid -> shadow[s].route = bank[s].route)
  end;

-- With nothing in flight, each route's hit bits are set exactly when a lookup
-- has returned it, and a free row holds no hit bit.
invariant "hit bits follow the winner"
  ((forall i: stage_t do !stage[i].valid end)
   & (forall i: delay_t do !delayed[i].valid end))
  -> forall s: slot_t do
       (!bank[s].valid -> !hit[s])
       & (bank[s].valid & hit[s] -> won[bank[s].route])
     end
     & forall r: route_t do
       (r != ROUTE_Q | present_q) & won[r]
         -> exists s: slot_t do bank[s].valid & hit[s] & bank[s].route = r end
     end;
