const
  DIE_A: 0;
  DIE_B: 1;
  QUIESCED_HOST: 0;
  LIVE_HOST: 1;
  CREDIT_SPACE: 4;
  MAX_RING: 2;
  CHANNEL_DEPTH: 2;
  SEQUENCED_DEPTH: 1;
  MAX_LEAD: 3;
  ROUND_LIMIT: 4;
  LIVE_TRAFFIC: false;
  HOT_RESET: true;

type
  die_t: 0..1;
  host_t: 0..1;
  credit_t: 0..CREDIT_SPACE - 1;
  ring_size_t: 1..MAX_RING;
  lead_t: -MAX_LEAD..MAX_LEAD;
  class_t: enum { POSTED, NONPOSTED, COMPLETION };
  message_t: enum { ANSWERED, DRAINED, STOPPED, HOST_DOWN, HOST_DOWN_ACK, HOST_UP };
  kind_t: enum { TLP, CTRL, UPDATE };
  state_t: enum { UP, ANSWERING, ANSWERED_SENT, DRAINING, DRAINED_SENT, STOPPED_SENT,
                  DOWN_SENT, ABORTING, DOWN };
  tracker_t: enum { FREE, QUEUED, SENT };

  -- lead is a ghost, epoch flips of the sender when it sent less flips of
  -- the receiver now, kept relative so that repeated re-initializations fold
  item_t: record
    kind: kind_t;
    host: host_t;
    class: class_t;
    message: message_t;
    flag: boolean;
    epoch: 0..1;
    limit: credit_t;
    live_limit: 0..1;
    lead: lead_t;
  end;

  channel_t: record
    count: 0..CHANNEL_DEPTH;
    item: array [0..CHANNEL_DEPTH - 1] of item_t;
  end;

  tunnel_t: record
    state: state_t;
    epoch: 0..1;
    tx_limit: credit_t;
    tx_consumed: credit_t;
    rx_freed: credit_t;
    ring_size: ring_size_t;
    ring: 0..MAX_RING;
    ingress_full: boolean;
    ingress: class_t;
    far_answered: boolean;
    far_report: boolean;
    reported: boolean;
    far_drained: boolean;
    far_stopped: boolean;
    far_flag: boolean;
    granted: boolean;
    rounds: 0..ROUND_LIMIT - 1;
    sent_up: boolean;
    far_up: boolean;
  end;

var
  link: array [die_t] of channel_t;
  tunnel: array [die_t] of tunnel_t;

  -- ghost, flips of die a less flips of die b
  a_lead: lead_t;

  -- host 0 root port on die a, whose completions never pass a write it
  -- has queued for want of a credit
  host_posted_credit: boolean;
  host_write_queued: boolean;

  -- host 0 function on die b
  function_nonposted_credit: boolean;
  function_stray_sent: boolean;
  tracker: tracker_t;
  abort_pending: boolean;

  -- host 1 from die a to die b with one ring slot; its counters never
  -- reset, so they are kept relative to the freed count of die b
  live_limit: 0..1;
  live_outstanding: 0..1;
  live_ring: boolean;

function far(d: die_t): die_t;
begin
  return 1 - d;
end;

function distance(high: credit_t; low: credit_t): credit_t;
begin
  return (high + CREDIT_SPACE - low) % CREDIT_SPACE;
end;

function available(d: die_t): credit_t;
begin
  return distance(tunnel[d].tx_limit, tunnel[d].tx_consumed);
end;

function advertised(d: die_t): credit_t;
begin
  return (tunnel[d].rx_freed + tunnel[d].ring_size) % CREDIT_SPACE;
end;

function in_quiesce(d: die_t): boolean;
begin
  return tunnel[d].state = ANSWERING | tunnel[d].state = ANSWERED_SENT
       | tunnel[d].state = DRAINING | tunnel[d].state = DRAINED_SENT
       | tunnel[d].state = STOPPED_SENT;
end;

-- P credits are held only while the far die owes no answer, because a
-- controller never lets a completion pass a write it has queued
function posted_held(d: die_t): boolean;
begin
  return d = DIE_A & in_quiesce(d) & tunnel[d].far_report;
end;

function requests_out(d: die_t): boolean;
begin
  return d = DIE_B & tracker = SENT;
end;

function port_open(d: die_t): boolean;
begin
  return tunnel[d].state = UP | in_quiesce(d);
end;

function inflight(d: die_t; host: host_t): 0..CHANNEL_DEPTH;
var
  count: 0..CHANNEL_DEPTH;
begin
  count := 0;
  for i: 0..CHANNEL_DEPTH - 1 do
    if i < link[d].count then
      if link[d].item[i].kind = TLP & link[d].item[i].host = host then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function first_update(d: die_t): 0..CHANNEL_DEPTH;
var
  position: 0..CHANNEL_DEPTH;
begin
  position := CHANNEL_DEPTH;
  for i: 0..CHANNEL_DEPTH - 1 do
    if position = CHANNEL_DEPTH & i < link[d].count then
      if link[d].item[i].kind = UPDATE then
        position := i;
      end;
    end;
  end;
  return position;
end;

-- one sequenced item in flight each way, plus one slot 0 update
function room(d: die_t): boolean;
begin
  return link[d].count - (first_update(d) < link[d].count ? 1 : 0) < SEQUENCED_DEPTH;
end;

-- rings

-- only the occupancy is kept, because nothing reads the class of a queued TLP
procedure ring_push(d: die_t);
begin
  if tunnel[d].ring >= tunnel[d].ring_size then
    error "egress ring overrun";
  end;
  tunnel[d].ring := tunnel[d].ring + 1;
end;

procedure ring_pop(d: die_t);
begin
  tunnel[d].ring := tunnel[d].ring - 1;
end;

procedure free_slot(d: die_t);
begin
  tunnel[d].rx_freed := (tunnel[d].rx_freed + 1) % CREDIT_SPACE;
end;

-- dropped TLPs return their credits as if drained
procedure ring_discard(d: die_t);
begin
  for i: 0..MAX_RING - 1 do
    if i < tunnel[d].ring then
      free_slot(d);
    end;
  end;
  tunnel[d].ring := 0;
end;

procedure ingress_push(d: die_t; class: class_t);
begin
  tunnel[d].ingress_full := true;
  tunnel[d].ingress := class;
end;

procedure ingress_clear(d: die_t);
begin
  tunnel[d].ingress_full := false;
  undefine tunnel[d].ingress;
end;

-- link

procedure link_push(d: die_t; item: item_t);
begin
  assert link[d].count < CHANNEL_DEPTH "link push with no room";
  link[d].item[link[d].count] := item;
  link[d].count := link[d].count + 1;
end;

procedure link_remove(d: die_t; position: 0..CHANNEL_DEPTH - 1);
begin
  for i: 0..CHANNEL_DEPTH - 2 do
    if i >= position & i + 1 < link[d].count then
      link[d].item[i] := link[d].item[i + 1];
    end;
  end;
  undefine link[d].item[link[d].count - 1];
  link[d].count := link[d].count - 1;
end;

procedure send_ctrl(d: die_t; message: message_t; flag: boolean);
var
  item: item_t;
begin
  undefine item;
  item.kind := CTRL;
  item.host := QUIESCED_HOST;
  item.message := message;
  item.flag := flag;
  link_push(d, item);
end;

procedure send_tlp(d: die_t; host: host_t; class: class_t);
var
  item: item_t;
begin
  undefine item;
  item.kind := TLP;
  item.host := host;
  if host = QUIESCED_HOST then
    item.class := class;
  end;
  link_push(d, item);
end;

function release_sent(): boolean;
begin
  for i: 0..CHANNEL_DEPTH - 1 do
    if i < link[DIE_B].count then
      if link[DIE_B].item[i].kind = CTRL & link[DIE_B].item[i].message = ANSWERED
         & link[DIE_B].item[i].flag then
        return true;
      end;
    end;
  end;
  return false;
end;

-- epochs

procedure shift_lead(d: die_t; flips: lead_t);
begin
  if d = DIE_A then
    a_lead := a_lead + flips;
  else
    a_lead := a_lead - flips;
  end;
  for i: 0..CHANNEL_DEPTH - 1 do
    if i < link[far(d)].count then
      if link[far(d)].item[i].kind = UPDATE
         | link[far(d)].item[i].kind = CTRL & link[far(d)].item[i].message = HOST_DOWN_ACK then
        link[far(d)].item[i].lead := link[far(d)].item[i].lead - flips;
      end;
    end;
  end;
end;

-- die b moves its partition at every re-initialization, die a keeps one slot
procedure flip_epoch(d: die_t);
begin
  if tunnel[d].ring > 0 then
    error "ring partition changed with TLPs in the ring";
  end;
  tunnel[d].epoch := 1 - tunnel[d].epoch;
  shift_lead(d, 1);
  tunnel[d].tx_limit := 0;
  tunnel[d].tx_consumed := 0;
  tunnel[d].rx_freed := 0;
  if d = DIE_B then
    tunnel[d].ring_size := MAX_RING + 1 - tunnel[d].ring_size;
  end;
end;

procedure release_port_credits(d: die_t);
begin
  if d = DIE_A then
    host_posted_credit := !(tunnel[d].ingress_full & tunnel[d].ingress = POSTED);
  else
    function_nonposted_credit := !(tunnel[d].ingress_full & tunnel[d].ingress = NONPOSTED);
  end;
end;

procedure release_posted(d: die_t);
begin
  if d = DIE_A & in_quiesce(d) & !posted_held(d) then
    host_posted_credit := !(tunnel[d].ingress_full & tunnel[d].ingress = POSTED);
  end;
end;

-- quiesce

procedure enter_quiesce(d: die_t);
begin
  tunnel[d].state := ANSWERING;
  tunnel[d].rounds := 0;
  tunnel[d].far_answered := false;
  if d = DIE_A then
    tunnel[d].far_report := false;
  else
    tunnel[d].reported := false;
  end;
  if d = DIE_B then
    function_stray_sent := false;
  end;
end;

procedure clear_round(d: die_t);
begin
  tunnel[d].far_drained := false;
  tunnel[d].far_stopped := false;
  undefine tunnel[d].far_flag;
  undefine tunnel[d].granted;
end;

procedure leave_quiesce(d: die_t);
begin
  clear_round(d);
  undefine tunnel[d].rounds;
  undefine tunnel[d].far_answered;
  undefine tunnel[d].far_report;
  undefine tunnel[d].reported;
  if d = DIE_B then
    undefine function_stray_sent;
  end;
end;

-- after STOPPED both ways
procedure decide(d: die_t);
begin
  if tunnel[d].granted | tunnel[d].far_flag then
    cover "second DRAINED round" true;
    if tunnel[d].rounds + 1 >= ROUND_LIMIT then
      error "quiesce keeps repeating";
    end;
    clear_round(d);
    tunnel[d].rounds := tunnel[d].rounds + 1;
    tunnel[d].state := DRAINING;
    return;
  end;

  if tunnel[d].rounds > 0 then
    cover "re-initialization after a repeated round" true;
  end;
  leave_quiesce(d);
  flip_epoch(d);
  tunnel[d].state := UP;
  release_port_credits(d);
end;

-- arrivals

procedure receive_tlp(d: die_t; class: class_t);
begin
  if tunnel[d].state = DOWN | tunnel[d].state = ABORTING then
    error "TLP for a host after its HOST_DOWN exchange";
  end;

  if tunnel[d].state = DOWN_SENT then
    cover "TLP for a host in hot reset dropped" true; -- needs HOT_RESET
    free_slot(d);
    return;
  end;

  if class = COMPLETION & !(d = DIE_B & tracker = SENT) then
    cover "stray completion dropped" true;
    free_slot(d);
    return;
  end;

  -- the first completion frees the entry, so a second one is stray
  if class = COMPLETION then
    tracker := FREE;
  end;

  if tunnel[d].state = DRAINED_SENT | tunnel[d].state = STOPPED_SENT then
    cover "TLP lands after own DRAINED" true;
  end;
  assert d = DIE_B | class = NONPOSTED "die a ring holds reads only";
  ring_push(d);
end;

procedure receive_ctrl(d: die_t; item: item_t);
begin
  switch item.message
  case ANSWERED:
    if tunnel[d].state = DOWN_SENT then
      cover "quiesce message dropped in hot reset" true; -- needs HOT_RESET
      return;
    end;
    if item.flag then
      if d != DIE_A | !in_quiesce(d) | !tunnel[d].far_report then
        error "flagged ANSWERED not expected";
      end;
      cover "P credits released for a late read" true;
      tunnel[d].far_report := false;
      release_posted(d);
      return;
    end;
    if tunnel[d].state = UP then
      enter_quiesce(d);
    end;
    if !(tunnel[d].state = ANSWERING | tunnel[d].state = ANSWERED_SENT)
       | tunnel[d].far_answered then
      error "ANSWERED not expected";
    end;
    if tunnel[d].state = ANSWERING then
      cover "far ANSWERED before own" true;
    end;
    tunnel[d].far_answered := true;
    if d = DIE_A then
      tunnel[d].far_report := true;
    end;
    if tunnel[d].state = ANSWERED_SENT then
      tunnel[d].state := DRAINING;
      undefine tunnel[d].far_answered;
    end;

  case DRAINED:
    if tunnel[d].state = DOWN_SENT then
      cover "quiesce message dropped in hot reset" true; -- needs HOT_RESET
      return;
    end;
    if !(tunnel[d].state = DRAINING | tunnel[d].state = DRAINED_SENT)
       | tunnel[d].far_drained then
      error "DRAINED not expected";
    end;
    tunnel[d].far_drained := true;
    if d = DIE_A then
      if !tunnel[d].far_report then
        cover "P credits held again on DRAINED" true;
      end;
      tunnel[d].far_report := true;
    end;

  case STOPPED:
    if tunnel[d].state = DOWN_SENT then
      cover "quiesce message dropped in hot reset" true; -- needs HOT_RESET
      return;
    end;
    if !(tunnel[d].state = DRAINED_SENT | tunnel[d].state = STOPPED_SENT)
       | !tunnel[d].far_drained | tunnel[d].far_stopped then
      error "STOPPED not expected";
    end;
    tunnel[d].far_stopped := true;
    tunnel[d].far_flag := item.flag;
    if tunnel[d].state = STOPPED_SENT then
      decide(d);
    end;

  case HOST_DOWN:
    if d != DIE_B | !port_open(d) then
      error "HOST_DOWN not expected";
    end;
    if in_quiesce(d) then
      cover "hot reset interrupts quiesce" true; -- needs HOT_RESET
      leave_quiesce(d);
    end;
    tunnel[d].state := ABORTING;
    function_nonposted_credit := false;

    -- queued completions go too, because die a would drop them and could
    -- not return their credits while it waits for HOST_DOWN_ACK
    if tunnel[d].ingress_full & tunnel[d].ingress = COMPLETION then
      cover "queued completion dropped on HOST_DOWN" true; -- needs HOT_RESET
    end;
    ingress_clear(d);
    if tracker != FREE then
      cover "completer abort for an outstanding request" true; -- needs HOT_RESET
      tracker := FREE;
      abort_pending := true;
    end;

  case HOST_DOWN_ACK:
    if d != DIE_A | tunnel[d].state != DOWN_SENT then
      error "HOST_DOWN_ACK not expected";
    end;

    -- take the epoch of die b rather than flipping, because a quiesce cut
    -- short by the reset can leave die b one flip ahead
    flip_epoch(d);
    if tunnel[d].epoch != item.epoch then
      cover "epoch taken from HOST_DOWN_ACK" true; -- needs HOT_RESET
    end;
    tunnel[d].epoch := item.epoch;
    shift_lead(d, item.lead - 1);
    tunnel[d].state := DOWN;
    tunnel[d].sent_up := false;
    tunnel[d].far_up := false;

  case HOST_UP:
    if tunnel[d].state != DOWN | tunnel[d].far_up then
      error "HOST_UP not expected";
    end;
    tunnel[d].far_up := true;
    if tunnel[d].sent_up then
      tunnel[d].state := UP;
      undefine tunnel[d].sent_up;
      undefine tunnel[d].far_up;
      release_port_credits(d);
    end;
  end;
end;

procedure receive_update(d: die_t; item: item_t);
begin
  if d = DIE_A & LIVE_TRAFFIC then
    if item.live_limit < live_outstanding then
      error "live host credit counter negative";
    end;
    live_limit := item.live_limit;
  end;

  -- die a takes its epoch from HOST_DOWN_ACK, so it trusts no update before it
  if tunnel[d].state = DOWN_SENT then
    cover "update ignored while waiting for HOST_DOWN_ACK" true; -- needs HOT_RESET
    return;
  end;
  if item.epoch != tunnel[d].epoch then
    cover "update from the other epoch ignored" true;
    return;
  end;
  if item.lead != 0 then
    error "stale credit update applied";
  end;
  tunnel[d].tx_limit := item.limit;
  if available(d) > MAX_RING then
    error "credit counter overflow";
  end;
end;

-- Every rule ends here. A stale update can only be ignored or fail, so
-- neither its limit nor how far behind it is matters. With both dies in one
-- epoch only differences of the credit counters matter, so each direction
-- is shifted to a consumed count of 0.
procedure canonicalize();
var
  offset: credit_t;
begin
  for d: die_t do
    for i: 0..CHANNEL_DEPTH - 1 do
      if i < link[d].count then
        if link[d].item[i].kind = UPDATE & link[d].item[i].lead < 0 then
          link[d].item[i].lead := -1;
          undefine link[d].item[i].limit;
        end;
      end;
    end;
  end;

  if a_lead = 0 then
    for d: die_t do
      offset := tunnel[d].tx_consumed;
      tunnel[d].tx_limit := distance(tunnel[d].tx_limit, offset);
      tunnel[d].tx_consumed := 0;
      tunnel[far(d)].rx_freed := distance(tunnel[far(d)].rx_freed, offset);
      for i: 0..CHANNEL_DEPTH - 1 do
        if i < link[far(d)].count then
          if link[far(d)].item[i].kind = UPDATE & link[far(d)].item[i].lead = 0 then
            link[far(d)].item[i].limit := distance(link[far(d)].item[i].limit, offset);
          end;
          assert link[far(d)].item[i].kind != UPDATE | link[far(d)].item[i].lead <= 0
            "update ahead of its receiver with both dies in one epoch";
        end;
      end;
    end;
  end;
end;

startstate "both dies up"
begin
  for d: die_t do
    undefine link[d];
    link[d].count := 0;

    undefine tunnel[d];
    tunnel[d].state := UP;
    tunnel[d].epoch := 0;
    tunnel[d].tx_limit := 0;
    tunnel[d].tx_consumed := 0;
    tunnel[d].rx_freed := 0;
    tunnel[d].ring_size := 1;
    tunnel[d].ring := 0;
    tunnel[d].ingress_full := false;
    clear_round(d);
  end;
  a_lead := 0;

  host_posted_credit := true;
  host_write_queued := false;

  function_nonposted_credit := true;
  undefine function_stray_sent;
  tracker := FREE;
  abort_pending := false;

  live_limit := 0;
  live_outstanding := 0;
  live_ring := false;
end;

-- host 0 controllers

rule "host queues a write"
  port_open(DIE_A) & !host_posted_credit & !host_write_queued
==>
begin
  host_write_queued := true;

  canonicalize();
end;

rule "host writes"
  host_posted_credit & port_open(DIE_A) & !tunnel[DIE_A].ingress_full
==>
begin
  host_write_queued := false;
  host_posted_credit := false;
  ingress_push(DIE_A, POSTED);

  canonicalize();
end;

rule "host answers a read"
  port_open(DIE_A) & tunnel[DIE_A].ring > 0 & !tunnel[DIE_A].ingress_full
  & !host_write_queued
==>
begin
  ring_pop(DIE_A);
  free_slot(DIE_A);
  ingress_push(DIE_A, COMPLETION);

  canonicalize();
end;

-- reads start only in UP, which keeps the run short
rule "function reads"
  function_nonposted_credit & tracker = FREE & tunnel[DIE_B].state = UP
  & !tunnel[DIE_B].ingress_full
==>
begin
  function_nonposted_credit := false;
  tracker := QUEUED;
  ingress_push(DIE_B, NONPOSTED);

  canonicalize();
end;

-- one per quiesce, in the DRAINED round where it can set the STOPPED flag
rule "function sends a stray completion"
  in_quiesce(DIE_B) & tunnel[DIE_B].state != ANSWERING & tunnel[DIE_B].state != ANSWERED_SENT
  & !function_stray_sent & !tunnel[DIE_B].ingress_full
==>
begin
  function_stray_sent := true;
  ingress_push(DIE_B, COMPLETION);

  canonicalize();
end;

rule "function takes a TLP from its ring"
  tunnel[DIE_B].ring > 0
  & (port_open(DIE_B) | tunnel[DIE_B].state = ABORTING)
==>
begin
  ring_pop(DIE_B);
  free_slot(DIE_B);

  canonicalize();
end;

-- host 0 arbiter

ruleset d: die_t do
  rule "grant host 0"
    tunnel[d].ingress_full & available(d) > 0 & room(d)
    & (tunnel[d].state = UP | tunnel[d].state = ANSWERING
       | tunnel[d].state = ANSWERED_SENT | tunnel[d].state = DRAINING
       | tunnel[d].state = DRAINED_SENT | tunnel[d].state = ABORTING)
  ==>
  var
    class: class_t;
  begin
    class := tunnel[d].ingress;
    ingress_clear(d);
    send_tlp(d, QUIESCED_HOST, class);
    tunnel[d].tx_consumed := (tunnel[d].tx_consumed + 1) % CREDIT_SPACE;

    if tunnel[d].state = DRAINED_SENT then
      cover "grant after own DRAINED" true;
      tunnel[d].granted := true;
    end;
    if class = NONPOSTED then
      tracker := SENT;
    end;
    if tunnel[d].state = UP then
      release_port_credits(d);
    else
      release_posted(d);
    end;

    canonicalize();
  end;
end;

-- credit updates, one slot 0 carrying both hosts' limits

ruleset d: die_t do
  -- die a stays silent between HOST_DOWN and HOST_DOWN_ACK, because die b
  -- can flip twice in that time and would take its old epoch as current
  rule "send credit update"
    link[d].count < CHANNEL_DEPTH & first_update(d) = CHANNEL_DEPTH
    & tunnel[d].state != DOWN_SENT
  ==>
  var
    item: item_t;
  begin
    undefine item;
    item.kind := UPDATE;
    item.host := QUIESCED_HOST;
    item.epoch := tunnel[d].epoch;
    item.limit := advertised(d);
    item.lead := (d = DIE_A ? a_lead : -a_lead);
    if d = DIE_B & LIVE_TRAFFIC then
      item.live_limit := 1;
    end;
    link_push(d, item);

    canonicalize();
  end;
end;

-- delivery

ruleset d: die_t do
  rule "deliver sequenced item"
    link[d].count > 0 & link[d].item[0].kind != UPDATE
  ==>
  var
    item: item_t;
  begin
    item := link[d].item[0];
    link_remove(d, 0);
    if item.kind = CTRL then
      receive_ctrl(far(d), item);
    elsif item.host = QUIESCED_HOST then
      receive_tlp(far(d), item.class);
    else
      if live_ring | live_outstanding = 0 then
        error "live host TLP duplicated";
      end;
      live_ring := true;
    end;

    canonicalize();
  end;

  -- slot 0 of a later flit can be applied before a replayed earlier flit
  rule "deliver update"
    first_update(d) < link[d].count
  ==>
  var
    item: item_t;
  begin
    item := link[d].item[first_update(d)];
    if first_update(d) > 0 then
      cover "update overtakes the sequenced stream" true;
    end;
    link_remove(d, first_update(d));
    receive_update(far(d), item);

    canonicalize();
  end;

  rule "lose update"
    first_update(d) < link[d].count
  ==>
  begin
    link_remove(d, first_update(d));

    canonicalize();
  end;
end;

-- quiesce

ruleset d: die_t do
  rule "software quiesces host 0"
    tunnel[d].state = UP
  ==>
  begin
    enter_quiesce(d);

    canonicalize();
  end;

  -- a read still in the ingress does not count, it is reported late
  rule "send ANSWERED"
    tunnel[d].state = ANSWERING & !requests_out(d) & room(d)
  ==>
  begin
    send_ctrl(d, ANSWERED, false);
    if d = DIE_B then
      tunnel[d].reported := true;
    end;
    if tunnel[d].far_answered then
      tunnel[d].state := DRAINING;
      undefine tunnel[d].far_answered;
    else
      tunnel[d].state := ANSWERED_SENT;
    end;

    canonicalize();
  end;

  rule "send flagged ANSWERED"
    requests_out(d) & in_quiesce(d) & tunnel[d].state != ANSWERING
    & tunnel[d].reported & room(d)
  ==>
  begin
    cover "read sent after the report" true;
    send_ctrl(d, ANSWERED, true);
    tunnel[d].reported := false;

    canonicalize();
  end;

  rule "send DRAINED"
    tunnel[d].state = DRAINING & !tunnel[d].ingress_full
    & tunnel[d].ring = 0 & (d = DIE_A | tracker = FREE)
    & room(d)
  ==>
  begin
    send_ctrl(d, DRAINED, false);
    tunnel[d].state := DRAINED_SENT;
    tunnel[d].granted := false;
    if d = DIE_B then
      tunnel[d].reported := true;
    end;

    canonicalize();
  end;

  -- an empty ring here means a clear exchange finds it empty too
  rule "send STOPPED"
    tunnel[d].state = DRAINED_SENT & tunnel[d].far_drained
    & tunnel[d].ring = 0 & room(d)
  ==>
  begin
    send_ctrl(d, STOPPED, tunnel[d].granted);
    tunnel[d].state := STOPPED_SENT;
    if tunnel[d].far_stopped then
      cover "far STOPPED before own" true;
      decide(d);
    end;

    canonicalize();
  end;
end;

-- hot reset

rule "host 0 hot reset on die a"
  HOT_RESET & port_open(DIE_A) & room(DIE_A)
==>
begin
  if in_quiesce(DIE_A) then
    cover "hot reset during quiesce" true; -- needs HOT_RESET
    leave_quiesce(DIE_A);
  end;
  host_posted_credit := false;
  host_write_queued := false;
  ingress_clear(DIE_A);
  ring_discard(DIE_A);
  send_ctrl(DIE_A, HOST_DOWN, false);
  tunnel[DIE_A].state := DOWN_SENT;

  canonicalize();
end;

rule "completer abort leaves the port"
  abort_pending
==>
begin
  abort_pending := false;

  canonicalize();
end;

-- the egress ring goes under the same drain timer as the aborts, because
-- a TLP left in it would be counted against the re-initialized credits
rule "drain timer expires"
  tunnel[DIE_B].state = ABORTING & (abort_pending | tunnel[DIE_B].ring > 0)
==>
begin
  if abort_pending then
    cover "completer abort discarded" true; -- needs HOT_RESET
    abort_pending := false;
  end;
  if tunnel[DIE_B].ring > 0 then
    cover "egress ring discarded before far hot reset" true; -- needs HOT_RESET
    ring_discard(DIE_B);
  end;

  canonicalize();
end;

-- far hot reset rises with the acknowledgement
rule "send HOST_DOWN_ACK"
  tunnel[DIE_B].state = ABORTING & !abort_pending & tunnel[DIE_B].ring = 0
  & !tunnel[DIE_B].ingress_full & room(DIE_B)
==>
var
  item: item_t;
begin
  flip_epoch(DIE_B);
  undefine item;
  item.kind := CTRL;
  item.host := QUIESCED_HOST;
  item.message := HOST_DOWN_ACK;
  item.flag := false;
  item.epoch := tunnel[DIE_B].epoch;
  item.lead := -a_lead;
  link_push(DIE_B, item);
  tunnel[DIE_B].state := DOWN;
  tunnel[DIE_B].sent_up := false;
  tunnel[DIE_B].far_up := false;

  canonicalize();
end;

ruleset d: die_t do
  rule "send HOST_UP"
    tunnel[d].state = DOWN & !tunnel[d].sent_up & room(d)
  ==>
  begin
    send_ctrl(d, HOST_UP, false);
    tunnel[d].sent_up := true;
    if tunnel[d].far_up then
      tunnel[d].state := UP;
      undefine tunnel[d].sent_up;
      undefine tunnel[d].far_up;
      release_port_credits(d);
    end;

    canonicalize();
  end;
end;

-- host 1

-- host 1 runs while host 0 is in a quiesce or hot reset on either die
rule "grant host 1"
  LIVE_TRAFFIC & live_limit > live_outstanding & room(DIE_A)
  & (tunnel[DIE_A].state != UP | tunnel[DIE_B].state != UP)
==>
begin
  send_tlp(DIE_A, LIVE_HOST, POSTED);
  live_outstanding := 1;

  canonicalize();
end;

rule "host 1 function takes a TLP"
  live_ring
==>
begin
  live_ring := false;
  live_outstanding := 0;
  live_limit := 0;
  for i: 0..CHANNEL_DEPTH - 1 do
    if i < link[DIE_B].count then
      if link[DIE_B].item[i].kind = UPDATE then
        if link[DIE_B].item[i].live_limit = 0 then
          error "live host credit counter overflow";
        end;
        link[DIE_B].item[i].live_limit := 0;
      end;
    end;
  end;

  canonicalize();
end;

-- properties

invariant "host 0 credits conserved"
  a_lead = 0
  ->
  forall d: die_t do
    distance(tunnel[d].tx_consumed, tunnel[far(d)].rx_freed)
      = tunnel[far(d)].ring + inflight(d, QUIESCED_HOST)
    & available(d) + tunnel[far(d)].ring + inflight(d, QUIESCED_HOST)
      <= tunnel[far(d)].ring_size
  end;

-- The root port answers a read only after the write it has queued, so while
-- die a holds P credits with a read outstanding, the release must be on its
-- way. A hot reset ends such a wait, so in the runs with hot resets only this
-- invariant can catch it.
invariant "P credits held only while no read waits or a release is sent"
  posted_held(DIE_A) & tracker = SENT
  ->
  in_quiesce(DIE_B) & tunnel[DIE_B].reported | release_sent();

invariant "dies two epochs apart only until HOST_DOWN_ACK"
  a_lead < -1 | a_lead > 1 -> tunnel[DIE_A].state = DOWN_SENT;

invariant "host 1 credits conserved"
  live_outstanding = (live_ring ? 1 : 0) + inflight(DIE_A, LIVE_HOST)
  & live_limit >= live_outstanding;

liveness "host 0 returns to UP on both dies in one epoch"
  tunnel[DIE_A].state = UP & tunnel[DIE_B].state = UP & a_lead = 0;

liveness "every read completes"
  tracker = FREE & !abort_pending;
