-- epoch flip, drain, retirement and replay, one rule firing per clock cycle

const
  DEPTH: 7;
  ROOT_READ: 1;
  NODE_READ: 5;
  EXIT: 7;
  FRAME: 4;
  NODES: 3;
  -- first cycle after the flip in which the old epoch's count is looked at
  RETIRE_FROM: 2;
  WAIT_FOR_DRAIN: true;

type
  epoch_t: 0..1;
  pos_t: 1..DEPTH;
  node_t: 0..NODES - 1;
  count_t: 0..DEPTH;
  build_t: enum { B_IDLE, B_BUILT, B_FLIPPED, B_REPLAY_READ, B_REPLAY_WAIT, B_REPLAY_WRITE };

  token_t: record
    valid: boolean;
    probe: boolean;
    epoch: epoch_t;
    root_gen: boolean;
    node: node_t;
    node_gen: boolean;
  end;

var
  epoch: epoch_t;
  frame: 0..FRAME - 1;
  pipe: array [pos_t] of token_t;
  count: array [epoch_t] of count_t;
  root: array [epoch_t] of node_t;
  root_gen: array [epoch_t] of boolean;
  node_free: array [node_t] of boolean;
  node_gen: array [node_t] of boolean;
  build: build_t;
  old_node: node_t;
  since_flip: 0..RETIRE_FROM;
  replay_value: node_t;

procedure clear_token(var t: token_t);
begin
  t.valid := false;
  undefine t.probe;
  undefine t.epoch;
  undefine t.root_gen;
  undefine t.node;
  undefine t.node_gen;
end;

function first_free(): node_t;
begin
  for n: node_t do
    if node_free[n] then return n; end;
  end;
  error "model bound: no free node";
  return 0;
end;

startstate
begin
  epoch := 0;
  frame := 0;
  for p: pos_t do
    clear_token(pipe[p]);
  end;
  count[0] := 0;
  count[1] := 0;
  root[0] := 0;
  root[1] := 0;
  root_gen[0] := false;
  root_gen[1] := false;
  for n: node_t do
    node_free[n] := n != 0;
    node_gen[n] := false;
  end;
  build := B_IDLE;
  undefine old_node;
  undefine replay_value;
  since_flip := 0;
end;

ruleset accept: boolean; flip: boolean do
  rule "clock"
    (!flip | build = B_BUILT) & (!accept | frame != FRAME - 1)
  ==>
  var key_epoch: epoch_t;
      shadow: epoch_t;
      t: token_t;
      enter: array [epoch_t] of 0..1;
      leave: array [epoch_t] of 0..1;
      slot: boolean;
      n: node_t;
  begin
    -- effective epoch: the new one already in the activation cycle
    key_epoch := epoch;
    if flip then key_epoch := 1 - epoch; end;
    shadow := 1 - epoch;
    slot := frame = FRAME - 1;

    -- reads of tokens in flight
    for p: pos_t do
      if pipe[p].valid & p = ROOT_READ then
        assert pipe[p].root_gen = root_gen[pipe[p].epoch] "root slot of the token's epoch rewritten while in flight";
        pipe[p].node := root[pipe[p].epoch];
        pipe[p].node_gen := node_gen[root[pipe[p].epoch]];
      end;
      if pipe[p].valid & !pipe[p].probe & p = NODE_READ then
        assert !node_free[pipe[p].node] "lookup reads a freed node";
        assert pipe[p].node_gen = node_gen[pipe[p].node] "lookup reads a rewritten node";
      end;
    end;

    -- replay probe returns the active root word
    if build = B_REPLAY_WAIT then
      for p: pos_t do
        if pipe[p].valid & pipe[p].probe & p = ROOT_READ then
          replay_value := root[pipe[p].epoch];
          build := B_REPLAY_WRITE;
        end;
      end;
    end;

    -- in-flight counts, enter at cycle 1 and exit at the last stage
    for e: epoch_t do
      enter[e] := 0;
      leave[e] := 0;
    end;
    if pipe[1].valid then enter[pipe[1].epoch] := 1; end;
    if pipe[EXIT].valid then leave[pipe[EXIT].epoch] := 1; end;

    -- new token: a lookup, or the slot token with the replay probe
    clear_token(t);
    if accept then
      t.valid := true;
      t.probe := false;
      t.epoch := key_epoch;
      t.root_gen := root_gen[key_epoch];
    end;
    if slot & build = B_REPLAY_READ then
      t.valid := true;
      t.probe := true;
      t.epoch := key_epoch;
      t.root_gen := root_gen[key_epoch];
      build := B_REPLAY_WAIT;
    end;

    -- builder: retirement, replay, next batch
    switch build
      case B_IDLE:
        if slot then
          -- copy on write of the one tree: new node, shadow root to it
          n := first_free();
          node_free[n] := false;
          node_gen[n] := !node_gen[n];
          root[shadow] := n;
          root_gen[shadow] := !root_gen[shadow];
          old_node := root[epoch];
          build := B_BUILT;
        end;
      case B_FLIPPED:
        -- shadow is now the old epoch
        if since_flip >= RETIRE_FROM & (!WAIT_FOR_DRAIN | count[shadow] = 0) then
          node_free[old_node] := true;
          undefine old_node;
          build := B_REPLAY_READ;
        end;
      case B_REPLAY_WRITE:
        if slot then
          root[shadow] := replay_value;
          root_gen[shadow] := !root_gen[shadow];
          undefine replay_value;
          build := B_IDLE;
        end;
    else
    end;
    if since_flip < RETIRE_FROM & build = B_FLIPPED then
      since_flip := since_flip + 1;
    end;

    -- advance
    for p: pos_t do
      if DEPTH + 1 - p > 1 then
        pipe[DEPTH + 1 - p] := pipe[DEPTH - p];
      end;
    end;
    pipe[1] := t;
    for e: epoch_t do
      count[e] := count[e] + enter[e] - leave[e];
    end;
    frame := (frame + 1) % FRAME;

    -- activation
    if flip then
      epoch := 1 - epoch;
      build := B_FLIPPED;
      since_flip := 0;
    end;
    if build != B_FLIPPED then
      since_flip := 0;
    end;
  end;
end;
