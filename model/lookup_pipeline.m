-- Lookup pipeline against route updates, cycle by cycle

const
  BLOCKS: 3;
  EPOCHS: 2;
  -- Cycles a publish waits after a default write, as built: until every
  -- lookup that read the old default has made its last table read
  DEFAULT_HOLD: 6;
  -- Stage 0 reads the root entry, POINTER_STAGE the parent of the leaf
  -- node and LEAF_STAGE the leaf node. The stages between stand for the
  -- levels in between.
  POINTER_STAGE: 4;
  LEAF_STAGE: 5;
  STAGES: 7;
  MAX_INFLIGHT: 4;

type
  block_t: 1..BLOCKS;
  epoch_t: 0..EPOCHS-1;
  stage_t: 0..STAGES-1;
  count_t: 0..MAX_INFLIGHT;
  hold_t: 0..DEFAULT_HOLD;

  -- Results: bit 0 miss, bit 1 route A, bit 2 default D
  answer_t: 0..2;
  answer_set_t: array [answer_t] of boolean;

  owner_e: enum { FREE, BUILDING, LIVE, LIMBO };
  builder_e: enum { B_IDLE, B_WRITE_LEAF, B_PUBLISH };
  choice_e: enum { NO_COMMAND, FLIP_DEFAULT, FLIP_ROUTE };

  slot_t: record
    valid: boolean;
    tag: epoch_t;
    dflt: boolean;
    leaf_block: block_t;
    leaf: boolean;
    allowed: answer_set_t;
  end;

var
  -- Tables: root entry default, level-1 pointer, leaf nodes
  dflt: boolean;
  pointer: block_t;
  leaf: array [block_t] of boolean;
  owner: array [block_t] of owner_e;
  tag: array [block_t] of epoch_t;

  pipe: array [stage_t] of slot_t;
  inflight: array [epoch_t] of count_t;
  epoch: epoch_t;

  builder: builder_e;
  fresh: block_t;
  hold: hold_t;

function answer(d: boolean; l: boolean): answer_t;
begin
  if l then return 1; endif;
  if d then return 2; endif;
  return 0;
end;

function next_epoch(e: epoch_t): epoch_t;
begin
  if e = EPOCHS - 1 then return 0; else return e + 1; endif;
end;

function epoch_reusable(e: epoch_t): boolean;
begin
  if inflight[e] != 0 then return false; endif;
  for b: block_t do
    if owner[b] = LIMBO & tag[b] = e then return false; endif;
  endfor;
  return true;
end;

function drained(e: epoch_t): boolean;
var
  t: epoch_t;
begin
  t := e;
  for i: epoch_t do
    if t != epoch then
      if inflight[t] != 0 then return false; endif;
      if t = 0 then t := EPOCHS - 1; else t := t - 1; endif;
    endif;
  endfor;
  return true;
end;

procedure clear_slot(s: stage_t);
begin
  pipe[s].valid := false;
  undefine pipe[s].tag;
  undefine pipe[s].dflt;
  undefine pipe[s].leaf_block;
  undefine pipe[s].leaf;
  undefine pipe[s].allowed;
end;

startstate
begin
  dflt := false;
  pointer := 1;
  for b: block_t do
    owner[b] := FREE;
    leaf[b] := false;
    tag[b] := 0;
  endfor;
  owner[1] := LIVE;
  leaf[1] := true;
  for s: stage_t do
    clear_slot(s);
  endfor;
  for e: epoch_t do
    inflight[e] := 0;
  endfor;
  epoch := 0;
  builder := B_IDLE;
  undefine fresh;
  hold := 0;
end;

ruleset admit: boolean; choice: choice_e do
  rule "clock"
    true
  ==>
  var
    before: answer_t;
    after: answer_t;
    write_dflt: boolean;
    write_pointer: boolean;
    write_leaf: boolean;
    granted: boolean;
    b: block_t;
    found: boolean;
  begin
    before := answer(dflt, leaf[pointer]);

    -- Check the answer leaving the pipeline
    if pipe[STAGES - 1].valid then
      assert pipe[STAGES - 1].allowed[answer(pipe[STAGES - 1].dflt, pipe[STAGES - 1].leaf)]
        "lookup returns an answer that never held during its flight";
    endif;

    -- Read the tables with this cycle's old contents
    if pipe[LEAF_STAGE].valid then
      assert owner[pipe[LEAF_STAGE].leaf_block] = LIVE | owner[pipe[LEAF_STAGE].leaf_block] = LIMBO
        "lookup reads a leaf block that is free or being rebuilt";
      pipe[LEAF_STAGE].leaf := leaf[pipe[LEAF_STAGE].leaf_block];
      inflight[pipe[LEAF_STAGE].tag] := inflight[pipe[LEAF_STAGE].tag] - 1;
    endif;
    if pipe[POINTER_STAGE].valid then
      pipe[POINTER_STAGE].leaf_block := pointer;
    endif;
    if pipe[0].valid then
      pipe[0].dflt := dflt;
    endif;

    -- Decide this cycle's writes
    write_dflt := false;
    write_pointer := false;
    write_leaf := false;
    granted := false;
    switch builder
    case B_IDLE:
      if choice = FLIP_DEFAULT then
        write_dflt := true;
      elsif choice = FLIP_ROUTE then
        found := false;
        for c: block_t do
          if owner[c] = FREE then b := c; found := true; endif;
        endfor;
        if found then
          owner[b] := BUILDING;
          fresh := b;
          builder := B_WRITE_LEAF;
        endif;
      endif;
    case B_WRITE_LEAF:
      write_leaf := true;
      builder := B_PUBLISH;
    case B_PUBLISH:
      if hold = 0 & epoch_reusable(next_epoch(epoch)) then
        write_pointer := true;
        granted := true;
      endif;
    endswitch;

    -- Apply the writes at the clock edge
    if write_dflt then
      dflt := !dflt;
    endif;
    if write_leaf then
      leaf[fresh] := !leaf[pointer];
    endif;
    if granted then
      owner[pointer] := LIMBO;
      tag[pointer] := epoch;
      owner[fresh] := LIVE;
      pointer := fresh;
      epoch := next_epoch(epoch);
      builder := B_IDLE;
      undefine fresh;
    endif;

    -- Count down the publish hold after a default write
    if write_dflt then
      hold := DEFAULT_HOLD;
    elsif hold != 0 then
      hold := hold - 1;
    endif;

    -- Reclaim one limbo block per cycle
    found := false;
    for c: block_t do
      if !found & owner[c] = LIMBO & tag[c] != epoch & drained(tag[c]) then
        owner[c] := FREE;
        leaf[c] := false;
        tag[c] := 0;
        found := true;
      endif;
    endfor;

    -- Record the answers that held during each flight
    after := answer(dflt, leaf[pointer]);
    for s: stage_t do
      if pipe[s].valid & s < LEAF_STAGE then
        pipe[s].allowed[after] := true;
      endif;
    endfor;

    -- Advance the pipeline and admit a new lookup
    for s := STAGES - 1 to 1 by -1 do
      pipe[s] := pipe[s - 1];
    endfor;
    clear_slot(0);
    if admit & inflight[epoch] < MAX_INFLIGHT then
      pipe[0].valid := true;
      pipe[0].tag := epoch;
      inflight[epoch] := inflight[epoch] + 1;
      for a: answer_t do
        pipe[0].allowed[a] := false;
      endfor;
      pipe[0].allowed[before] := true;
      pipe[0].allowed[after] := true;
    endif;
  end;
end;

invariant "one live leaf block"
  owner[pointer] = LIVE
  & forall b: block_t do (owner[b] = LIVE) -> (b = pointer) endforall;

liveness "a route change is published"
  builder = B_IDLE;
