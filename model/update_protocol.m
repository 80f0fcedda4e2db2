-- Update protocol between the rebuilder, the allocator and the lookups

const
  BLOCKS: 3;
  LOOKUPS: 2;
  EPOCHS: 2;
  VERSIONS: 3;
  -- Publish write in a later step than the grant (the faulty variant)
  SPLIT_PUBLISH: false;
  -- Refuse to enter an epoch whose tag is still in limbo
  LIMBO_TAG_CHECK: true;

type
  block_t: 1..BLOCKS;
  lookup_t: 1..LOOKUPS;
  epoch_t: 0..EPOCHS-1;
  version_t: 0..VERSIONS-1;
  count_t: 0..LOOKUPS;

  owner_e: enum { FREE, BUILDING, LIVE, RETIRING, LIMBO };

  request_e: enum { REQ_NONE, REQ_ALLOC, REQ_RETIRE, REQ_PUBLISH, REQ_ABORT };
  response_e: enum { RSP_NONE, RSP_ALLOC_OK, RSP_ALLOC_FAIL, RSP_GRANT, RSP_ABORT_DONE };

  builder_e: enum { B_IDLE, B_WAIT_ALLOC, B_BUILT, B_RETIRED, B_WAIT_GRANT, B_WRITE, B_WAIT_ABORT, B_WAIT_LIMBO };
  lookup_e: enum { L_IDLE, L_ADMITTED, L_HOLDING };

  block_state_t: record
    owner: owner_e;
    tag: epoch_t;
    data: version_t;
  end;

  lookup_state_t: record
    state: lookup_e;
    tag: epoch_t;
    held: block_t;
    seen: version_t;
  end;

var
  blocks: array [block_t] of block_state_t;
  lookups: array [lookup_t] of lookup_state_t;
  inflight: array [epoch_t] of count_t;
  epoch: epoch_t;
  root: block_t;

  -- Builder to allocator, allocator to builder, one message each way
  request: request_e;
  request_block: block_t;
  response: response_e;
  response_block: block_t;

  builder: builder_e;
  fresh: block_t;
  retried: boolean;

function next_epoch(e: epoch_t): epoch_t;
begin
  if e = EPOCHS - 1 then return 0; else return e + 1; endif;
end;

-- True when no lookup of epoch e or older is in flight
function drained(e: epoch_t): boolean;
var
  t: epoch_t;
begin
  t := e;
  -- Walk back from e to the current epoch, exclusive
  for i: epoch_t do
    if t != epoch then
      if inflight[t] != 0 then return false; endif;
      if t = 0 then t := EPOCHS - 1; else t := t - 1; endif;
    endif;
  endfor;
  return true;
end;

function lookups_of(e: epoch_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for l: lookup_t do
    if lookups[l].state != L_IDLE then
      if lookups[l].tag = e then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- An epoch can be entered again once its lookups and its limbo are gone
function epoch_reusable(e: epoch_t): boolean;
begin
  if inflight[e] != 0 then return false; endif;
  if !LIMBO_TAG_CHECK then return true; endif;
  for b: block_t do
    if blocks[b].owner = LIMBO & blocks[b].tag = e then return false; endif;
  endfor;
  return true;
end;

function any_free(): boolean;
begin
  for b: block_t do
    if blocks[b].owner = FREE then return true; endif;
  endfor;
  return false;
end;

function limbo_empty(): boolean;
begin
  for b: block_t do
    if blocks[b].owner = LIMBO then return false; endif;
  endfor;
  return true;
end;

procedure send_response(r: response_e; b: block_t);
begin
  assert response = RSP_NONE "allocator answer overwrites an unread answer";
  response := r;
  response_block := b;
end;

procedure send_request(r: request_e; b: block_t);
begin
  assert request = REQ_NONE "builder request overwrites an unread request";
  request := r;
  request_block := b;
end;

procedure publish_write();
begin
  root := fresh;
end;

startstate
begin
  for b: block_t do
    blocks[b].owner := FREE;
    blocks[b].tag := 0;
    blocks[b].data := 0;
  endfor;
  blocks[1].owner := LIVE;
  root := 1;
  for l: lookup_t do
    lookups[l].state := L_IDLE;
    undefine lookups[l].tag;
    undefine lookups[l].held;
    undefine lookups[l].seen;
  endfor;
  for e: epoch_t do
    inflight[e] := 0;
  endfor;
  epoch := 0;
  request := REQ_NONE;
  undefine request_block;
  response := RSP_NONE;
  undefine response_block;
  builder := B_IDLE;
  undefine fresh;
  retried := false;
end;

-- Lookups

ruleset l: lookup_t do
  rule "admit lookup"
    lookups[l].state = L_IDLE & inflight[epoch] < LOOKUPS
  ==>
  begin
    lookups[l].state := L_ADMITTED;
    lookups[l].tag := epoch;
    inflight[epoch] := inflight[epoch] + 1;
  end;

  rule "read pointer"
    lookups[l].state = L_ADMITTED
  ==>
  begin
    assert SPLIT_PUBLISH | blocks[root].owner = LIVE | blocks[root].owner = RETIRING "lookup follows a pointer to a block that is not live";
    lookups[l].state := L_HOLDING;
    lookups[l].held := root;
    lookups[l].seen := blocks[root].data;
  end;

  rule "last table read"
    lookups[l].state = L_HOLDING
  ==>
  var b: block_t;
  begin
    b := lookups[l].held;
    assert blocks[b].owner = LIVE | blocks[b].owner = RETIRING | blocks[b].owner = LIMBO
      "lookup reads a block that was freed or reallocated";
    assert blocks[b].data = lookups[l].seen "lookup reads data that changed under it";
    inflight[lookups[l].tag] := inflight[lookups[l].tag] - 1;
    lookups[l].state := L_IDLE;
    undefine lookups[l].tag;
    undefine lookups[l].held;
    undefine lookups[l].seen;
  end;
end;

-- Builder

rule "start command"
  builder = B_IDLE & request = REQ_NONE
==>
begin
  retried := false;
  send_request(REQ_ALLOC, root);
  undefine request_block;
  builder := B_WAIT_ALLOC;
end;

rule "allocation answered"
  response != RSP_NONE & builder = B_WAIT_ALLOC
==>
begin
  switch response
  case RSP_ALLOC_OK:
    fresh := response_block;
    builder := B_BUILT;
  case RSP_ALLOC_FAIL:
    if !retried & !limbo_empty() then
      builder := B_WAIT_LIMBO;
    else
      -- Pool full: nothing was allocated, the command ends
      builder := B_IDLE;
    endif;
  else
    error "builder gets an answer it does not expect while allocating";
  endswitch;
  response := RSP_NONE;
  undefine response_block;
end;

rule "retry after limbo drains"
  builder = B_WAIT_LIMBO & limbo_empty() & request = REQ_NONE
==>
begin
  retried := true;
  send_request(REQ_ALLOC, root);
  undefine request_block;
  builder := B_WAIT_ALLOC;
end;

rule "write new subtree"
  builder = B_BUILT
==>
begin
  assert blocks[fresh].owner = BUILDING "builder writes a block it does not own";
  blocks[fresh].data := (blocks[root].data + 1) % VERSIONS;
  builder := B_RETIRED;
end;

rule "retire old subtree"
  builder = B_RETIRED & request = REQ_NONE
==>
begin
  send_request(REQ_RETIRE, root);
  builder := B_WAIT_GRANT;
end;

rule "request publish"
  builder = B_WAIT_GRANT & request = REQ_NONE & response = RSP_NONE
==>
begin
  send_request(REQ_PUBLISH, fresh);
  builder := B_WRITE;
end;

rule "abort command"
  (builder = B_WAIT_GRANT) & request = REQ_NONE & response = RSP_NONE
==>
begin
  send_request(REQ_ABORT, fresh);
  builder := B_WAIT_ABORT;
end;

rule "publish granted"
  response != RSP_NONE & builder = B_WRITE
==>
begin
  switch response
  case RSP_GRANT:
    if SPLIT_PUBLISH then
      publish_write();
    endif;
    builder := B_IDLE;
    undefine fresh;
  else
    error "builder gets an answer it does not expect while publishing";
  endswitch;
  response := RSP_NONE;
  undefine response_block;
end;

rule "abort answered"
  response != RSP_NONE & builder = B_WAIT_ABORT
==>
begin
  switch response
  case RSP_ABORT_DONE:
    builder := B_IDLE;
    undefine fresh;
  else
    error "builder gets an answer it does not expect while aborting";
  endswitch;
  response := RSP_NONE;
  undefine response_block;
end;

-- Allocator

rule "allocator takes a request"
  request != REQ_NONE & response = RSP_NONE
  & !(request = REQ_PUBLISH & !epoch_reusable(next_epoch(epoch)))
==>
var b: block_t;
begin
  switch request
  case REQ_ALLOC:
    if any_free() then
      for c: block_t do
        if blocks[c].owner = FREE then b := c; endif;
      endfor;
      blocks[b].owner := BUILDING;
      send_response(RSP_ALLOC_OK, b);
    else
      send_response(RSP_ALLOC_FAIL, root);
      undefine response_block;
    endif;
  case REQ_RETIRE:
    b := request_block;
    if blocks[b].owner != LIVE then
      error "retire of a block that is not live";
    endif;
    blocks[b].owner := RETIRING;
  case REQ_PUBLISH:
    b := request_block;
    if blocks[b].owner != BUILDING then
      error "publish of a block that is not being built";
    endif;
    -- Grant cycle: publish write, epoch advance and limbo entry together
    if !SPLIT_PUBLISH then
      publish_write();
    endif;
    blocks[b].owner := LIVE;
    for c: block_t do
      if blocks[c].owner = RETIRING then
        blocks[c].owner := LIMBO;
        blocks[c].tag := epoch;
      endif;
    endfor;
    epoch := next_epoch(epoch);
    send_response(RSP_GRANT, b);
  case REQ_ABORT:
    b := request_block;
    if blocks[b].owner != BUILDING then
      error "abort of a block that is not being built";
    endif;
    blocks[b].owner := FREE;
    for c: block_t do
      if blocks[c].owner = RETIRING then
        blocks[c].owner := LIVE;
      endif;
    endfor;
    send_response(RSP_ABORT_DONE, b);
  else
    error "allocator gets a request it does not expect";
  endswitch;
  request := REQ_NONE;
  undefine request_block;
end;

ruleset b: block_t do
  rule "reclaim from limbo"
    blocks[b].owner = LIMBO & blocks[b].tag != epoch & drained(blocks[b].tag)
  ==>
  begin
    blocks[b].owner := FREE;
    blocks[b].tag := 0;
    blocks[b].data := 0;
  end;
end;

-- Ownership

invariant "exactly one live root"
  SPLIT_PUBLISH | (blocks[root].owner = LIVE | blocks[root].owner = RETIRING)
  & forall b: block_t do (blocks[b].owner = LIVE) -> (b = root) endforall;

invariant "at most one block being built"
  forall b: block_t do forall c: block_t do
    (blocks[b].owner = BUILDING & blocks[c].owner = BUILDING) -> b = c
  endforall endforall;

invariant "in-flight counts match the lookups"
  forall e: epoch_t do inflight[e] = lookups_of(e) endforall;

-- Progress

liveness "every command ends"
  builder = B_IDLE;

liveness "limbo drains"
  limbo_empty();
