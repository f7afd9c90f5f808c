-- Order-entry session messages

const
  NUM_MSGS: 2;
  LONGEST: 2;
  NUM_WORDS: NUM_MSGS - 1 + LONGEST;
  PEER_MSGS: 1;
  MSS: 2;
  BAG: 2;
  RETRY_MAX: 1;
  CLIENT_BUF: 1;
  PEER_BUF: 2;
  LOSSES: 1;
  SEQ_TOP: NUM_WORDS + 2;

type
  Side: enum { CLIENT, EXCHANGE };
  TcpState: enum { LISTEN, SYN_SENT, SYN_RCVD, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2,
                   CLOSING, TIME_WAIT, CLOSE_WAIT, LAST_ACK, CLOSED };
  Seq: 0..SEQ_TOP;
  Window: 0..PEER_BUF;
  Length: 0..MSS;
  Word: 1..NUM_WORDS;
  MsgId: 1..NUM_MSGS;
  MsgLength: 1..LONGEST;
  Slot: scalarset(BAG);
  Verdict: enum { UNKNOWN, PASS, REJECT };
  Fate: enum { WAITING, COMMITTED, REMOVED };

  Segment: record
    source: Side;
    syn: boolean;
    ack: boolean;
    fin: boolean;
    rst: boolean;
    seq: Seq;
    ack_number: Seq;
    window: Window;
    length: Length;
    words: array [0..MSS - 1] of Word;
  end;

  Endpoint: record
    state: TcpState;
    lost: boolean;
    snd_una: Seq;
    snd_nxt: Seq;
    snd_max: Seq;
    data_end: Seq;
    fin_sent: boolean;
    closing: boolean;
    peer_window: Window;
    duplicates: 0..3;
    rewind: boolean;
    retries: 0..RETRY_MAX;
    answered: boolean;
    rcv_nxt: Seq;
    held: Window;
    ack_owed: boolean;
  end;

var
  net: array [Slot] of Segment;
  used: array [Slot] of boolean;
  end_point: array [Side] of Endpoint;

  -- client messages and their verdicts
  arrived: 0..NUM_MSGS;
  verdicts: 0..NUM_MSGS;
  verdict: array [MsgId] of Verdict;
  fate: array [MsgId] of Fate;
  orders_on: boolean;
  stream: array [1..NUM_WORDS] of Word;
  exchange_got: array [1..NUM_WORDS] of Word;
  received: array [Side] of 0..NUM_WORDS;
  losses: 0..LOSSES;

  -- new-data frame of the client on the wire
  wire: boolean;
  wire_spec: boolean;
  wire_flushed: boolean;
  wire_length: Length;
  wire_words: array [0..MSS - 1] of Word;

-- Client messages: the last one is the long one, and words are numbered in request order

function message_length(id: MsgId): MsgLength;
begin
  if id = NUM_MSGS then return LONGEST; else return 1; endif;
end;

function first_word(id: MsgId): Word;
begin
  return id;
end;

function message_of(word: Word): MsgId;
begin
  if word < NUM_MSGS then return word; else return NUM_MSGS; endif;
end;

function head_waiting(): 0..NUM_MSGS;
var head: 0..NUM_MSGS;
begin
  head := 0;
  for id: MsgId do
    if head = 0 & id <= arrived & fate[id] = WAITING then head := id; endif;
  endfor;
  return head;
end;

-- Window helpers

function other(side: Side): Side;
begin
  if side = CLIENT then return EXCHANGE; else return CLIENT; endif;
end;

function buffer_size(side: Side): Window;
begin
  if side = CLIENT then return CLIENT_BUF; else return PEER_BUF; endif;
end;

function receive_window(side: Side): Window;
begin
  return buffer_size(side) - end_point[side].held;
end;

function min(a: Seq; b: Seq): Seq;
begin
  if a < b then return a; else return b; endif;
end;

function synchronized(state: TcpState): boolean;
begin
  return state != LISTEN & state != SYN_SENT & state != SYN_RCVD & state != CLOSED;
end;

function may_send_data(state: TcpState): boolean;
begin
  return state = ESTABLISHED | state = CLOSE_WAIT;
end;

-- Words of the client's next new-data segment, whole messages only, or 0
function new_data_words(speculative: boolean): Length;
var
  ep: Endpoint;
  usable: 0..MSS;
  count: Length;
  stop: boolean;
begin
  ep := end_point[CLIENT];
  if !may_send_data(ep.state) | wire | ep.fin_sent | ep.snd_nxt != ep.snd_max then return 0; endif;
  if ep.snd_max - ep.snd_una >= ep.peer_window then return 0; endif;
  usable := min(ep.snd_una + ep.peer_window - ep.snd_max, MSS);
  count := 0;
  stop := false;
  for id: MsgId do
    if !stop & id <= arrived & fate[id] = WAITING then
      if speculative then
        if verdict[id] = UNKNOWN & message_length(id) <= usable then
          count := message_length(id);
        endif;
        stop := true;
      elsif verdict[id] = PASS & count + message_length(id) <= usable then
        count := count + message_length(id);
      else
        stop := true;
      endif;
    endif;
  endfor;
  return count;
end;

-- Closed window: no whole word, or nothing outstanding and too small for the first message.
-- The client never splits a message, and with nothing outstanding no ACK is due to open it.
function closed(side: Side): boolean;
var
  ep: Endpoint;
  head: 0..NUM_MSGS;
begin
  ep := end_point[side];
  if ep.peer_window = 0 then return true; endif;
  if side = EXCHANGE | !may_send_data(ep.state) | ep.fin_sent | ep.snd_una != ep.snd_max then
    return false;
  endif;
  head := head_waiting();
  return head != 0 & ep.peer_window < message_length(head);
end;

function data_waits(side: Side): boolean;
begin
  if end_point[side].snd_nxt < end_point[side].snd_max then return true; endif;
  if side = CLIENT then return head_waiting() != 0; endif;
  return end_point[side].snd_max < PEER_MSGS + 1 & !end_point[side].fin_sent;
end;

-- Standard acceptability test on a segment's sequence space
function acceptable(side: Side; seq: Seq; span: 0..MSS + 1): boolean;
var right: 0..SEQ_TOP + PEER_BUF;
begin
  right := end_point[side].rcv_nxt + receive_window(side);
  if span = 0 then
    if receive_window(side) = 0 then
      return seq = end_point[side].rcv_nxt;
    else
      return end_point[side].rcv_nxt <= seq & seq < right;
    endif;
  endif;
  if receive_window(side) = 0 then return false; endif;
  return (end_point[side].rcv_nxt <= seq & seq < right)
       | (end_point[side].rcv_nxt < seq + span & seq + span <= right);
end;

function bag_count(): 0..BAG;
var count: 0..BAG;
begin
  count := 0;
  for slot: Slot do
    if used[slot] then count := count + 1; endif;
  endfor;
  return count;
end;

function msg_word(side: Side; seq: Seq): Word;
begin
  if side = CLIENT then return stream[seq]; else return seq; endif;
end;

-- Steps that send on their own wait for a free slot, and a delivery frees the slot for its
-- answer, so segments are lost only by the loss rule
function room(): boolean;
begin
  return bag_count() < BAG;
end;

procedure place(segment: Segment);
var placed: boolean;
begin
  placed := false;
  for slot: Slot do
    if !placed & !used[slot] then
      net[slot] := segment;
      used[slot] := true;
      placed := true;
    endif;
  endfor;
  assert placed "segment sent into a full network";
end;

procedure send(side: Side; syn: boolean; fin: boolean; rst: boolean;
               seq: Seq; length: Length);
var segment: Segment;
begin
  undefine segment;
  segment.source := side;
  segment.syn := syn;
  segment.fin := fin;
  segment.rst := rst;
  segment.seq := seq;
  segment.length := length;
  segment.ack := synchronized(end_point[side].state) | end_point[side].state = SYN_RCVD;
  if segment.ack then
    segment.ack_number := end_point[side].rcv_nxt;
    end_point[side].ack_owed := false;
  endif;
  if end_point[side].state = CLOSED then
    segment.window := 0;
  else
    segment.window := receive_window(side);
  endif;
  for index: 0..MSS - 1 do
    if index < length then
      segment.words[index] := msg_word(side, seq + index);
    endif;
  endfor;
  place(segment);
end;

procedure send_ack(side: Side);
begin
  send(side, false, false, false, end_point[side].snd_nxt, 0);
end;

-- End a connection and drop what it no longer uses
procedure close_endpoint(side: Side; lost: boolean);
begin
  end_point[side].state := CLOSED;
  end_point[side].lost := lost;
  undefine end_point[side].snd_nxt;
  undefine end_point[side].peer_window;
  undefine end_point[side].duplicates;
  undefine end_point[side].rewind;
  undefine end_point[side].retries;
  end_point[side].answered := false;
  undefine end_point[side].rcv_nxt;
  undefine end_point[side].held;
  end_point[side].closing := false;
  end_point[side].ack_owed := false;
  if side = CLIENT then
    orders_on := false;
    for id: MsgId do
      if id <= arrived & fate[id] = WAITING then fate[id] := REMOVED; endif;
    endfor;
    if wire then wire_flushed := true; endif;
  endif;
end;

procedure reset_endpoint(side: Side);
begin
  send(side, false, false, true, end_point[side].snd_nxt, 0);
  close_endpoint(side, true);
end;

-- Frame boundary: a pending move back of snd_nxt takes effect here
procedure frame_boundary(side: Side);
begin
  if end_point[side].rewind then
    end_point[side].snd_nxt := end_point[side].snd_una;
    end_point[side].rewind := false;
  endif;
end;

-- Receive one segment at a synchronized endpoint
procedure receive_synchronized(side: Side; segment: Segment);
var
  ep: Endpoint;
  span: 0..MSS + 1;
  take: Length;
  offset: Length;
  ours_acked: boolean;
begin
  ep := end_point[side];
  span := segment.length;
  if segment.fin then span := span + 1; endif;

  -- Check an RST against the window
  if segment.rst then
    if ep.rcv_nxt <= segment.seq & segment.seq <= ep.rcv_nxt + receive_window(side) then
      close_endpoint(side, true);
    endif;
    return;
  endif;

  -- Answer an unacceptable segment with an ACK
  if !acceptable(side, segment.seq, span) then
    send_ack(side);
    return;
  endif;

  -- Answer a SYN with an ACK and drop it
  if segment.syn then
    send_ack(side);
    return;
  endif;

  assert segment.ack "synchronized segment without ACK";

  -- Drop an ACK of data not yet sent
  if segment.ack_number > ep.snd_max then
    send_ack(side);
    return;
  endif;

  -- Advance snd_una or count a duplicate
  if segment.ack_number > ep.snd_una then
    ep.snd_una := segment.ack_number;
    ep.duplicates := 0;
    ep.retries := 0;
    if ep.snd_nxt < ep.snd_una then ep.snd_nxt := ep.snd_una; endif;
  elsif segment.ack_number = ep.snd_una & segment.length = 0 & !segment.fin
        & segment.window = ep.peer_window & ep.snd_una < ep.snd_max then
    if ep.duplicates < 3 then ep.duplicates := ep.duplicates + 1; endif;
    if ep.duplicates = 3 then ep.rewind := true; ep.duplicates := 0; endif;
  endif;

  -- Take the window from every acceptable segment that acknowledges snd_una or more. The
  -- model leaves out the standard check on which segment last updated the window, so a
  -- reordered segment can set a stale window here, which only adds behaviours.
  if segment.ack_number >= ep.snd_una then
    ep.peer_window := segment.window;

    -- Note an answer that leaves no whole word. A timeout needs data outstanding, so only
    -- such an answer can close the window for it, and only such an answer clears a retry.
    if side = CLIENT then ep.answered := segment.window = 0; endif;
  endif;

  -- Move on when our FIN is acknowledged
  ours_acked := ep.fin_sent & ep.snd_una = ep.snd_max;
  if ours_acked then
    switch ep.state
      case FIN_WAIT_1: ep.state := FIN_WAIT_2;
      case CLOSING: ep.state := TIME_WAIT;
      case LAST_ACK:
        end_point[side] := ep;
        close_endpoint(side, false);
        return;
    endswitch;
  endif;

  -- Take payload that starts at or before rcv_nxt and reaches past it
  if segment.length > 0 then
    if segment.seq <= ep.rcv_nxt & ep.rcv_nxt < segment.seq + segment.length then
      offset := ep.rcv_nxt - segment.seq;
      take := segment.length - offset;
      if take > buffer_size(side) - ep.held then take := buffer_size(side) - ep.held; endif;
      for index: 0..MSS - 1 do
        if index >= offset & index < offset + take then
          assert segment.words[index] = msg_word(other(side), ep.rcv_nxt + index - offset)
            "received word differs from the sent stream";
          if side = EXCHANGE then
            exchange_got[ep.rcv_nxt + index - offset] := segment.words[index];
          endif;
        endif;
      endfor;
      ep.rcv_nxt := ep.rcv_nxt + take;
      ep.held := ep.held + take;
      received[side] := received[side] + take;
      ep.ack_owed := true;
    else
      ep.ack_owed := true;
    endif;
  endif;

  -- Take a FIN in order
  if segment.fin & segment.seq + segment.length = ep.rcv_nxt then
    ep.rcv_nxt := ep.rcv_nxt + 1;
    ep.ack_owed := true;
    switch ep.state
      case ESTABLISHED: ep.state := CLOSE_WAIT;
      case FIN_WAIT_1: ep.state := CLOSING;
      case FIN_WAIT_2: ep.state := TIME_WAIT;
    endswitch;
  endif;

  end_point[side] := ep;
  if ep.rewind & !(side = CLIENT & wire) then frame_boundary(side); endif;

  -- Acknowledge at once at the exchange, which has no delayed ACK here
  if side = EXCHANGE & ep.ack_owed then send_ack(side); endif;
end;

-- Receive one segment in any state
procedure receive(side: Side; segment: Segment);
var span: 0..MSS + 1;
begin
  switch end_point[side].state
    case CLOSED:
      -- Answer every segment but an RST with an RST
      if !segment.rst then
        if segment.ack then
          send(side, false, false, true, segment.ack_number, 0);
        else
          send(side, false, false, true, 0, 0);
        endif;
      endif;

    case LISTEN:
      assert side = EXCHANGE "client in LISTEN";
      if segment.rst then
        -- nothing
      elsif segment.syn & !segment.ack then
        end_point[side].rcv_nxt := segment.seq + 1;
        end_point[side].state := SYN_RCVD;
        end_point[side].snd_nxt := 1;
        end_point[side].snd_max := 1;
        end_point[side].peer_window := segment.window;
        send(side, true, false, false, 0, 0);
      else
        error "exchange in LISTEN got a segment other than SYN";
      endif;

    case SYN_SENT:
      if segment.rst then
        if segment.ack & segment.ack_number = 1 then close_endpoint(side, true); endif;
      elsif segment.syn & segment.ack & segment.ack_number = 1 then
        end_point[side].snd_una := 1;
        end_point[side].rcv_nxt := segment.seq + 1;
        end_point[side].state := ESTABLISHED;
        end_point[side].retries := 0;
        end_point[side].peer_window := segment.window;
        end_point[side].duplicates := 0;
        orders_on := true;
        arrived := NUM_MSGS;
        send_ack(side);
      elsif segment.ack then
        -- An ACK that misses the SYN gets an RST at its ACK number
        send(side, false, false, true, segment.ack_number, 0);
        error "SYN_SENT got an ACK that misses the SYN";
      else
        error "SYN_SENT got a SYN without ACK";
      endif;

    case SYN_RCVD:
      if segment.rst then
        if segment.seq = end_point[side].rcv_nxt then close_endpoint(side, true); endif;
      elsif segment.syn then
        -- Repeated SYN: answer with the SYN-ACK again
        send(side, true, false, false, 0, 0);
      elsif segment.ack & segment.ack_number = 1 then
        end_point[side].snd_una := 1;
        end_point[side].state := ESTABLISHED;
        end_point[side].retries := 0;
        end_point[side].duplicates := 0;
        receive_synchronized(side, segment);
      elsif segment.ack then
        send(side, false, false, true, segment.ack_number, 0);
      else
        error "SYN_RCVD got a segment without ACK";
      endif;

  else
    receive_synchronized(side, segment);
  endswitch;
end;

startstate
begin
  for slot: Slot do
    used[slot] := false;
    undefine net[slot];
  endfor;

  undefine end_point;
  for side: Side do
    end_point[side].lost := false;
    end_point[side].snd_una := 0;
    end_point[side].snd_nxt := 0;
    end_point[side].snd_max := 0;
    end_point[side].fin_sent := false;
    end_point[side].closing := false;
    end_point[side].rewind := false;
    end_point[side].retries := 0;
    end_point[side].answered := false;
    end_point[side].held := 0;
    end_point[side].ack_owed := false;
  endfor;

  -- Connect the client, exchange listening
  end_point[EXCHANGE].state := LISTEN;
  end_point[EXCHANGE].data_end := PEER_MSGS + 1;
  end_point[CLIENT].state := SYN_SENT;
  end_point[CLIENT].data_end := 1;
  end_point[CLIENT].snd_nxt := 1;
  end_point[CLIENT].snd_max := 1;
  send(CLIENT, true, false, false, 0, 0);

  arrived := 0;
  verdicts := 0;
  for id: MsgId do
    verdict[id] := UNKNOWN;
    fate[id] := WAITING;
  endfor;
  orders_on := false;
  undefine stream;
  undefine exchange_got;
  for side: Side do received[side] := 0; endfor;
  losses := LOSSES;
  wire := false;
  wire_spec := false;
  wire_flushed := false;
  undefine wire_length;
  undefine wire_words;
end;

-- Network: deliver any segment in flight, or lose one

ruleset slot: Slot do
  rule "deliver"
    used[slot]
  ==>
  var segment: Segment;
  begin
    segment := net[slot];
    used[slot] := false;
    undefine net[slot];
    receive(other(segment.source), segment);
  end;

  rule "lose"
    used[slot] & losses > 0
  ==>
  begin
    losses := losses - 1;
    used[slot] := false;
    undefine net[slot];
  end;
endruleset;

-- Client verdicts, in request order

ruleset pass: boolean do
  rule "verdict"
    verdicts < arrived
  ==>
  var id: MsgId;
  begin
    id := verdicts + 1;
    verdicts := id;
    if pass then verdict[id] := PASS; else verdict[id] := REJECT; endif;

    -- Remove a rejected message not on the wire
    if !pass & fate[id] = WAITING
       & !(wire & wire_spec & message_of(wire_words[0]) = id) then
      fate[id] := REMOVED;
    endif;
  end;
endruleset;

-- Client new data, speculative or firm, committed or aborted at the last beat

ruleset speculative: boolean do
  rule "client starts new data"
    new_data_words(speculative) > 0
  ==>
  var
    count: Length;
    index: 0..MSS;
  begin
    count := new_data_words(speculative);
    index := 0;
    undefine wire_words;
    for id: MsgId do
      if id <= arrived & fate[id] = WAITING then
        for part: 0..LONGEST - 1 do
          if part < message_length(id) & index < count then
            wire_words[index] := first_word(id) + part;
            index := index + 1;
          endif;
        endfor;
      endif;
    endfor;
    wire := true;
    wire_spec := speculative;
    wire_flushed := false;
    wire_length := count;
  end;
endruleset;

rule "client last beat"
  wire & room()
==>
var
  ep: Endpoint;
  commit: boolean;
  id: MsgId;
begin
  ep := end_point[CLIENT];
  commit := !wire_flushed & ep.state != CLOSED;
  if wire_spec then
    id := message_of(wire_words[0]);
    commit := commit & verdict[id] = PASS;
    if verdict[id] = REJECT then fate[id] := REMOVED; endif;
  endif;

  if commit then
    for index: 0..MSS - 1 do
      if index < wire_length then
        stream[ep.snd_max + index] := wire_words[index];
        fate[message_of(wire_words[index])] := COMMITTED;
      endif;
    endfor;
    send(CLIENT, false, false, false, ep.snd_max, wire_length);
    end_point[CLIENT].snd_max := ep.snd_max + wire_length;
    end_point[CLIENT].data_end := ep.snd_max + wire_length;
    if end_point[CLIENT].rewind then
      frame_boundary(CLIENT);
    else
      end_point[CLIENT].snd_nxt := ep.snd_max + wire_length;
    endif;
  elsif ep.state != CLOSED then
    frame_boundary(CLIENT);
  endif;

  wire := false;
  wire_spec := false;
  wire_flushed := false;
  undefine wire_length;
  undefine wire_words;
end;

-- Exchange new data

rule "exchange sends data"
  room() & may_send_data(end_point[EXCHANGE].state)
  & !end_point[EXCHANGE].fin_sent
  & end_point[EXCHANGE].snd_nxt = end_point[EXCHANGE].snd_max
  & end_point[EXCHANGE].snd_max < PEER_MSGS + 1
  & end_point[EXCHANGE].snd_max - end_point[EXCHANGE].snd_una < end_point[EXCHANGE].peer_window
==>
var seq: Seq;
begin
  seq := end_point[EXCHANGE].snd_max;
  send(EXCHANGE, false, false, false, seq, 1);
  end_point[EXCHANGE].snd_max := seq + 1;
  end_point[EXCHANGE].snd_nxt := seq + 1;
end;

-- Both sides: retransmission, probes, ACKs, close, timers

ruleset side: Side do
  rule "retransmit"
    room() & synchronized(end_point[side].state)
    & end_point[side].snd_nxt < end_point[side].snd_max
    & !(side = CLIENT & wire)
  ==>
  var
    ep: Endpoint;
    length: Length;
    limit: Seq;
    fin: boolean;
  begin
    ep := end_point[side];
    length := 0;
    fin := false;
    if ep.snd_nxt < ep.data_end then
      limit := min(ep.data_end, ep.snd_una + ep.peer_window);
      if limit <= ep.snd_nxt then return; endif;
      length := min(limit - ep.snd_nxt, MSS);
      fin := ep.fin_sent & ep.snd_nxt + length = ep.data_end;
    else
      fin := true;
    endif;
    send(side, false, fin, false, ep.snd_nxt, length);
    end_point[side].snd_nxt := ep.snd_nxt + length;
    if fin then end_point[side].snd_nxt := ep.snd_max; endif;
  end;

  -- Persist expiry and its probe, while the window is closed and data waits
  rule "probe"
    room() & synchronized(end_point[side].state) & !(side = CLIENT & wire)
    & closed(side) & data_waits(side)
  ==>
  var ep: Endpoint;
  begin
    ep := end_point[side];
    if side = CLIENT then
      -- Zero-length probe one below snd_una, which the peer must answer with an ACK
      send(side, false, false, false, ep.snd_una - 1, 0);
    else
      -- Standard probe: one word past the closed window
      if ep.snd_nxt = ep.snd_max & ep.snd_max < PEER_MSGS + 1 & !ep.fin_sent then
        send(side, false, false, false, ep.snd_max, 1);
        end_point[side].snd_max := ep.snd_max + 1;
        end_point[side].snd_nxt := ep.snd_max + 1;
      endif;
    endif;
  end;

  rule "pure ack"
    room() & side = CLIENT & end_point[side].ack_owed & end_point[side].state != CLOSED
  ==>
  begin
    send_ack(side);
  end;

  rule "read"
    room() & end_point[side].state != CLOSED & end_point[side].held > 0
  ==>
  var before: Window;
  begin
    -- Read the whole buffer in one step, which leaves out partial reads of the exchange
    before := receive_window(side);
    end_point[side].held := 0;

    -- Owe a window update when the window reaches one MSS, or the whole buffer when smaller
    if before < min(MSS, buffer_size(side)) & receive_window(side) >= min(MSS, buffer_size(side)) then
      end_point[side].ack_owed := true;
      if side = EXCHANGE then send_ack(side); endif;
    endif;
  end;

  rule "close"
    (end_point[side].state = ESTABLISHED | end_point[side].state = CLOSE_WAIT)
    & !end_point[side].closing
  ==>
  begin
    end_point[side].closing := true;
    if side = CLIENT then orders_on := false; endif;
  end;

  rule "send fin"
    room() & end_point[side].closing & !end_point[side].fin_sent
    & end_point[side].snd_nxt = end_point[side].snd_max
    & !(side = CLIENT & (wire | head_waiting() != 0))
    & !(side = EXCHANGE & end_point[side].snd_max < PEER_MSGS + 1)
  ==>
  var ep: Endpoint;
  begin
    ep := end_point[side];
    send(side, false, true, false, ep.snd_max, 0);
    end_point[side].fin_sent := true;
    end_point[side].snd_max := ep.snd_max + 1;
    end_point[side].snd_nxt := ep.snd_max + 1;
    if ep.state = ESTABLISHED then
      end_point[side].state := FIN_WAIT_1;
    else
      end_point[side].state := LAST_ACK;
    endif;
  end;

  -- Time out only with nothing in flight, which leaves out spurious timeouts
  rule "timeout"
    bag_count() = 0
    & ((synchronized(end_point[side].state) & end_point[side].snd_una < end_point[side].snd_max)
       | end_point[side].state = SYN_SENT | end_point[side].state = SYN_RCVD)
  ==>
  var answered: boolean;
  begin
    -- The client's expiry after an answer to its closed window is not a retry
    answered := side = CLIENT & synchronized(end_point[side].state)
                & closed(side) & end_point[side].answered;
    end_point[side].answered := false;
    if answered then
      end_point[side].retries := 0;
    elsif end_point[side].retries = RETRY_MAX then
      reset_endpoint(side);
      return;
    else
      end_point[side].retries := end_point[side].retries + 1;
    endif;
    if end_point[side].state = SYN_SENT then
      send(side, true, false, false, 0, 0);
    elsif end_point[side].state = SYN_RCVD then
      send(side, true, false, false, 0, 0);
    else
      end_point[side].rewind := true;
      if !(side = CLIENT & wire) then frame_boundary(side); endif;
    endif;
  end;

  -- Give up on a peer that never sends its FIN, since nothing else would end FIN_WAIT_2
  rule "fin wait 2 timer"
    room() & end_point[side].state = FIN_WAIT_2
  ==>
  begin
    reset_endpoint(side);
  end;

  rule "time wait ends"
    end_point[side].state = TIME_WAIT
  ==>
  begin
    close_endpoint(side, false);
  end;
endruleset;

rule "session over"
  end_point[CLIENT].state = CLOSED
  & (end_point[EXCHANGE].state = CLOSED | end_point[EXCHANGE].state = LISTEN)
  & bag_count() = 0 & !wire
==>
begin
end;

-- Exchange gets exactly the committed stream, in order, never an aborted message
invariant "exchange stream is committed stream"
  forall seq: 1..NUM_WORDS do
    seq <= received[EXCHANGE]
    -> (seq < end_point[CLIENT].data_end & exchange_got[seq] = stream[seq]
        & fate[message_of(stream[seq])] = COMMITTED)
  endforall;

invariant "committed words in request order, once each"
  forall seq: 1..NUM_WORDS do
    forall later: 1..NUM_WORDS do
      (seq < later & later < end_point[CLIENT].data_end) -> stream[seq] < stream[later]
    endforall
  endforall;

invariant "committed words are exactly the committed messages, whole"
  forall word: Word do
    (fate[message_of(word)] = COMMITTED)
    = (exists seq: 1..NUM_WORDS do seq < end_point[CLIENT].data_end & stream[seq] = word endexists)
  endforall;

invariant "exchange never acknowledges uncommitted data"
  forall slot: Slot do
    (used[slot] & net[slot].source = EXCHANGE & net[slot].ack)
    -> net[slot].ack_number <= end_point[CLIENT].snd_max
  endforall;

invariant "client send sequence order"
  end_point[CLIENT].state = CLOSED
  | (end_point[CLIENT].snd_una <= end_point[CLIENT].snd_nxt
     & end_point[CLIENT].snd_nxt <= end_point[CLIENT].snd_max);

-- Waiting orders with nothing outstanding, nothing in flight and nothing unread at the exchange
-- get no ACK that could open the window, so they must go now or keep the persist timer running
invariant "waiting orders never depend on the peer"
  (may_send_data(end_point[CLIENT].state) & !end_point[CLIENT].fin_sent & !wire
   & end_point[CLIENT].snd_una = end_point[CLIENT].snd_max & head_waiting() != 0
   & bag_count() = 0
   & (end_point[EXCHANGE].state = CLOSED | end_point[EXCHANGE].held = 0))
  -> (new_data_words(false) > 0 | new_data_words(true) > 0 | closed(CLIENT));

invariant "graceful close delivers both streams whole"
  (end_point[CLIENT].state = CLOSED & end_point[EXCHANGE].state = CLOSED
   & !end_point[CLIENT].lost & !end_point[EXCHANGE].lost)
  -> (received[EXCHANGE] = end_point[CLIENT].data_end - 1
      & received[CLIENT] = PEER_MSGS
      & forall id: MsgId do id <= arrived -> fate[id] != WAITING endforall);
