-- Order-entry transmit pipeline

const
  NUM_MSGS: 3;
  LONGEST: 2;
  NUM_WORDS: NUM_MSGS - 1 + LONGEST;
  WORD: 2;
  MSS: 2;
  RING: 2;
  HEADER: 2;
  WINDOW_MAX: LONGEST * WORD;
  SEQ_TOP: NUM_WORDS * WORD;
  NO_ACK: SEQ_TOP + 1;

type
  Seq: 0..SEQ_TOP;
  MsgId: 1..NUM_MSGS;
  MsgLength: 1..LONGEST;
  Label: 1..NUM_WORDS;
  WordIndex: 0..NUM_WORDS - 1;
  Address: 0..RING - 1;
  Words: 0..MSS;
  Beat: 0..HEADER + MSS;
  Verdict: enum { UNKNOWN, PASS, REJECT };
  Fate: enum { WAITING, COMMITTED, REMOVED };
  Kind: enum { IDLE, PURE_ACK, RETRANSMIT, NEW_DATA, PROBE };
  Event: enum { NOTHING, TIMEOUT, REQUEST, ORDERS_OFF, PERSIST };
  VerdictInput: enum { NO_VERDICT, GIVE_PASS, GIVE_REJECT };

var
  -- queue and verdicts
  arrived: 0..NUM_MSGS;
  verdicts: 0..NUM_MSGS;
  verdict: array [MsgId] of Verdict;
  fate: array [MsgId] of Fate;
  orders_on: boolean;

  -- session
  snd_una: Seq;
  snd_nxt: Seq;
  snd_max: Seq;
  peer_window: 0..WINDOW_MAX;
  duplicates: 0..2;
  rewind: boolean;
  ack_owed: boolean;
  probe_owed: boolean;
  stream: array [WordIndex] of Label;

  -- transmit ring
  ring_word: array [Address] of WordIndex;
  ring_label: array [Address] of Label;

  -- frame on the wire
  kind: Kind;
  speculative: boolean;
  flushed: boolean;
  frame_seq: Seq;
  frame_words: Words;
  beat: Beat;
  staged: Words;
  payload: array [0..MSS - 1] of Label;
  last_offered: boolean;
  last_abort: boolean;

-- Client messages: the last one is the long one, and words are labelled in request order

function message_length(id: MsgId): MsgLength;
begin
  if id = NUM_MSGS then return LONGEST; else return 1; endif;
end;

function first_label(id: MsgId): Label;
begin
  return id;
end;

function message_of(label: Label): MsgId;
begin
  if label < NUM_MSGS then return label; else return NUM_MSGS; endif;
end;

function round_down(seq: Seq): Seq;
begin
  return seq - seq % WORD;
end;

function min(a: Seq; b: Seq): Seq;
begin
  if a < b then return a; else return b; endif;
end;

function max(a: Seq; b: Seq): Seq;
begin
  if a > b then return a; else return b; endif;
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

-- Words of the next new-data segment, whole messages only, or 0. A head message with an
-- unknown verdict goes alone and speculatively.
function new_data_words(): Words;
var
  head: 0..NUM_MSGS;
  usable: 0..NUM_WORDS;
  count: Words;
  stop: boolean;
begin
  head := head_waiting();
  if snd_nxt != snd_max | head = 0 | snd_una + peer_window < snd_max + WORD then return 0; endif;
  usable := min((snd_una + peer_window - snd_max) / WORD, (snd_una + RING * WORD - snd_max) / WORD);
  if usable > MSS then usable := MSS; endif;
  if verdict[head] = UNKNOWN then
    if message_length(head) <= usable then return message_length(head); endif;
    return 0;
  endif;
  count := 0;
  stop := false;
  for id: MsgId do
    if !stop & id >= head & id <= arrived & fate[id] = WAITING then
      if verdict[id] = PASS & count + message_length(id) <= usable then
        count := count + message_length(id);
      else
        stop := true;
      endif;
    endif;
  endfor;
  return count;
end;

-- Closed window: no whole word, or nothing outstanding and too small for the first message.
-- With nothing outstanding no ACK is due to open it.
function closed(): boolean;
var head: 0..NUM_MSGS;
begin
  if peer_window < WORD then return true; endif;
  head := head_waiting();
  return snd_una = snd_max & head != 0 & peer_window < message_length(head) * WORD;
end;

function persist_runs(): boolean;
begin
  return closed() & (snd_nxt < snd_max | head_waiting() != 0);
end;

procedure end_frame();
begin
  kind := IDLE;
  speculative := false;
  flushed := false;
  last_offered := false;
  last_abort := false;
  undefine frame_seq;
  undefine frame_words;
  undefine beat;
  undefine staged;
  undefine payload;
end;

-- Pick the next segment at a frame boundary
procedure choose_segment();
var
  count: Words;
  index: Words;
  limit: Seq;
begin
  -- Apply a pending move back of snd_nxt
  if rewind then
    snd_nxt := round_down(snd_una);
    rewind := false;
  endif;

  if ack_owed then
    kind := PURE_ACK;
    ack_owed := false;
    frame_seq := snd_nxt;
    frame_words := 0;
    beat := 0;
    return;
  endif;

  -- Resend from the ring up to snd_max, within the window
  if snd_nxt < snd_max then
    if snd_una + peer_window < snd_max then
      limit := round_down(snd_una + peer_window);
    else
      limit := snd_max;
    endif;
    if limit > snd_nxt then
      kind := RETRANSMIT;
      frame_seq := snd_nxt;
      frame_words := min((limit - snd_nxt) / WORD, MSS);
      beat := 0;
      staged := 0;
      return;
    endif;
  endif;

  -- New data: a firm batch, or the head message alone while its verdict is unknown
  count := new_data_words();
  if count > 0 then
    speculative := verdict[head_waiting()] = UNKNOWN;
    index := 0;
    undefine payload;
    for id: MsgId do
      if id <= arrived & fate[id] = WAITING then
        for part: 0..LONGEST - 1 do
          if part < message_length(id) & index < count then
            payload[index] := first_label(id) + part;
            index := index + 1;
          endif;
        endfor;
      endif;
    endfor;
    kind := NEW_DATA;
    frame_seq := snd_max;
    frame_words := count;
    beat := 0;
    return;
  endif;

  -- Zero-length probe one below snd_una while the window is closed
  if probe_owed & closed() then
    probe_owed := false;
    -- The probe carries snd_una - 1 and no data, so it needs no frame sequence here
    kind := PROBE;
    frame_words := 0;
    beat := 0;
    return;
  endif;
end;

-- Settle a frame whose last beat was taken
procedure last_beat_taken();
var
  word: WordIndex;
  frame_end: Seq;
  old_max: Seq;
begin
  if kind = NEW_DATA | kind = RETRANSMIT then
    frame_end := frame_seq + frame_words * WORD;
  endif;
  switch kind
    case NEW_DATA:
      if last_abort then
        if speculative & verdict[message_of(payload[0])] = REJECT then
          fate[message_of(payload[0])] := REMOVED;
        endif;
      else
        old_max := snd_max;
        for index: 0..MSS - 1 do
          if index < frame_words then
            word := (frame_seq / WORD) + index;
            assert isundefined(stream[word]) "commit over a committed word";
            assert payload[index] != first_label(message_of(payload[index]))
                   | fate[message_of(payload[index])] = WAITING
              "commit of a flushed or settled message";
            stream[word] := payload[index];
            fate[message_of(payload[index])] := COMMITTED;
          endif;
        endfor;
        snd_max := frame_end;
        assert snd_max = old_max + frame_words * WORD "snd_max moved by other than the length";
        if !rewind then snd_nxt := max(snd_nxt, frame_end); endif;
      endif;
    case RETRANSMIT:
      if !rewind then snd_nxt := max(snd_nxt, frame_end); endif;
  endswitch;
  end_frame();
end;

startstate
begin
  arrived := 0;
  verdicts := 0;
  for id: MsgId do
    verdict[id] := UNKNOWN;
    fate[id] := WAITING;
  endfor;
  orders_on := true;
  snd_una := 0;
  snd_nxt := 0;
  snd_max := 0;
  peer_window := WINDOW_MAX;
  duplicates := 0;
  rewind := false;
  ack_owed := false;
  probe_owed := false;
  undefine stream;
  undefine ring_word;
  undefine ring_label;
  end_frame();
end;

-- One clock cycle with its inputs
procedure clock(ready: boolean; verdict_input: VerdictInput; event: Event;
                ack_number: 0..NO_ACK; window: 0..WINDOW_MAX);
var
    id: MsgId;
    last: boolean;
    word: WordIndex;
    address: Address;
  begin
    -- Transmit: boundary, staging read, or one beat
    if kind = IDLE then
      choose_segment();
    elsif kind = RETRANSMIT & staged < frame_words then
      word := frame_seq / WORD + staged;
      address := word % RING;
      assert ring_word[address] = word & ring_label[address] = stream[word]
        "staging read a ring word that differs from the committed stream";
      payload[staged] := ring_label[address];
      staged := staged + 1;
    else
      last := beat = HEADER + frame_words - 1;

      -- Fix the abort flag when the last beat is first offered
      if last & !last_offered then
        last_offered := true;
        last_abort := kind = NEW_DATA
          & (flushed | (speculative & verdict[message_of(payload[0])] != PASS));
      endif;

      if ready then
        if beat >= HEADER then
          word := frame_seq / WORD + beat - HEADER;
          address := word % RING;
          if kind = NEW_DATA then
            -- Write the ring as a new-data beat leaves
            assert isundefined(ring_word[address]) | (ring_word[address] + 1) * WORD <= snd_una
                   | ring_word[address] = word
              "overwrote an unacknowledged ring word";
            ring_word[address] := word;
            ring_label[address] := payload[beat - HEADER];
          else
            assert payload[beat - HEADER] = stream[word]
              "retransmitted word differs from the committed stream";
          endif;
        endif;
        if last then
          last_beat_taken();
        else
          beat := beat + 1;
        endif;
      endif;
    endif;

    -- Verdicts, in request order
    if verdict_input != NO_VERDICT then
      id := verdicts + 1;
      verdicts := id;
      if verdict_input = GIVE_PASS then
        verdict[id] := PASS;
      else
        verdict[id] := REJECT;
        if fate[id] = WAITING & !(kind = NEW_DATA & speculative & message_of(payload[0]) = id) then
          fate[id] := REMOVED;
        endif;
      endif;
    endif;

    -- Requests, orders-off and timers
    switch event
      case REQUEST:
        arrived := arrived + 1;
      case ORDERS_OFF:
        orders_on := false;
        for other: MsgId do
          if other <= arrived & fate[other] = WAITING
             & !(kind = NEW_DATA & last_offered & !last_abort
                 & exists index: 0..MSS - 1 do
                     index < frame_words & message_of(payload[index]) = other
                   endexists) then
            fate[other] := REMOVED;
          endif;
        endfor;
        if kind = NEW_DATA & !last_offered then flushed := true; endif;
      case TIMEOUT:
        rewind := true;
        duplicates := 0;
        if closed() then probe_owed := true; endif;
      case PERSIST:
        probe_owed := true;
    endswitch;

    -- ACK processing
    if ack_number != NO_ACK then
      if ack_number > snd_max then
        ack_owed := true;
      else
        if ack_number > snd_una then
          snd_una := ack_number;
          duplicates := 0;
          if snd_nxt < round_down(snd_una) then snd_nxt := round_down(snd_una); endif;
        elsif ack_number = snd_una & window = peer_window & snd_una < snd_max then
          if duplicates = 2 then
            duplicates := 0;
            rewind := true;
          else
            duplicates := duplicates + 1;
          endif;
        endif;
        peer_window := window;
      endif;
    endif;

    -- Drop an owed probe once the window is open
    if !closed() then probe_owed := false; endif;

    -- Drop ring words and stream words no longer needed
    for address: Address do
      if kind = IDLE & !isundefined(ring_word[address])
         & (ring_word[address] + 1) * WORD <= snd_una then
        undefine ring_word[address];
        undefine ring_label[address];
      endif;
    endfor;
    if snd_una = snd_max & kind = IDLE & snd_nxt = snd_max then duplicates := 0; endif;
end;

-- At most one verdict, event or ACK in a cycle, beside the MAC's ready

ruleset ready: boolean do
  rule "cycle"
    ready | kind != IDLE
  ==>
  begin
    clock(ready, NO_VERDICT, NOTHING, NO_ACK, 0);
  end;
endruleset;

ruleset ready: boolean; verdict_input: VerdictInput do
  rule "cycle with verdict"
    (ready | kind != IDLE) & verdict_input != NO_VERDICT & verdicts < arrived
  ==>
  begin
    clock(ready, verdict_input, NOTHING, NO_ACK, 0);
  end;
endruleset;

ruleset ready: boolean; event: Event do
  rule "cycle with event"
    (ready | kind != IDLE) & event != NOTHING
    & (event != TIMEOUT | snd_una < snd_max)
    & (event != REQUEST | (orders_on & arrived < NUM_MSGS))
    & (event != ORDERS_OFF | orders_on)
    & (event != PERSIST | (persist_runs() & !probe_owed))
  ==>
  begin
    clock(ready, NO_VERDICT, event, NO_ACK, 0);
  end;
endruleset;

-- Every ACK beyond snd_max acts alike, so only the first such number is offered
ruleset ready: boolean; ack_number: 0..SEQ_TOP; window: 0..WINDOW_MAX do
  rule "cycle with ACK"
    (ready | kind != IDLE) & ack_number >= snd_una & ack_number <= snd_max + 1
  ==>
  begin
    clock(ready, NO_VERDICT, NOTHING, ack_number, window);
  end;
endruleset;

invariant "send sequence order"
  round_down(snd_una) <= snd_nxt & snd_nxt <= snd_max;

invariant "committed stream in request order"
  forall word: WordIndex do
    forall later: WordIndex do
      (word < later & (later + 1) * WORD <= snd_max) -> stream[word] < stream[later]
    endforall
  endforall;

invariant "committed words are exactly the committed messages, whole"
  forall label: Label do
    (fate[message_of(label)] = COMMITTED)
    = (exists word: WordIndex do (word + 1) * WORD <= snd_max & stream[word] = label endexists)
  endforall;

invariant "unacknowledged words held in the ring"
  forall word: WordIndex do
    (word * WORD + WORD > snd_una & (word + 1) * WORD <= snd_max)
    -> (ring_word[word % RING] = word & ring_label[word % RING] = stream[word])
  endforall;

invariant "abort flag stable while offered"
  kind != NEW_DATA | !last_offered | last_abort
  | (!flushed & (!speculative | verdict[message_of(payload[0])] = PASS));

-- With nothing outstanding no ACK is due, so a waiting message must go at the next boundary
-- or keep the persist timer running
invariant "waiting messages never depend on the peer"
  (kind = IDLE & snd_una = snd_max & head_waiting() != 0)
  -> (new_data_words() > 0 | persist_runs());

liveness "committed data can be acknowledged"
  snd_una = snd_max;

liveness "every request can settle"
  forall id: MsgId do id <= arrived -> fate[id] != WAITING endforall;
