-- Capelin-PSN link protocol: one source, go-back-N sender, framer verdict,
-- packet-buffer commit and rollback, dispatcher refusals

const
  NUM_PACKETS: 3;       -- packets the sender has to deliver
  WINDOW: 2;            -- packets sent and not yet known to be accepted
  WIRE_SLOTS: 2;        -- packets on the ingress wire
  DECODE_SLOTS: 2;      -- packets between header check and verdict
  DISPATCH_SLOTS: 2;    -- committed packets waiting in the dispatcher
  RESPONSE_SLOTS: 2;    -- responses in each response class

type
  seq_t: 0..NUM_PACKETS - 1;
  count_t: 0..NUM_PACKETS;

  wire_packet_t: record
    seq: seq_t;
    corrupt: boolean;   -- body fails RS or CRC
  end;

  decode_packet_t: record
    seq: seq_t;
    corrupt: boolean;
    hunt: boolean;      -- a header was lost ahead of this packet
  end;

  cause_t: enum { HEADER, CRC, SEQ, REFUSED };

  response_kind_t: enum { ACK_RESPONSE, ERROR_RESPONSE };

  response_t: record
    kind: response_kind_t;
    cause: cause_t;     -- ERROR only
    seq: seq_t;         -- ACK and REFUSED only
    expected: count_t;  -- ERROR only
  end;

  class_t: enum { VERDICT_CLASS, DISPATCH_CLASS };

var
  -- sender
  base: count_t;        -- oldest packet not known to be accepted
  next: count_t;        -- next packet to send
  sent_high: count_t;   -- one past the highest packet ever sent

  -- ingress wire
  wire: array [0..WIRE_SLOTS - 1] of wire_packet_t;
  wire_count: 0..WIRE_SLOTS;

  -- framer
  hunting: boolean;
  decode: array [0..DECODE_SLOTS - 1] of decode_packet_t;
  decode_count: 0..DECODE_SLOTS;
  expected: count_t;    -- committed expected sequence number

  -- dispatcher
  dispatch: array [0..DISPATCH_SLOTS - 1] of seq_t;
  dispatch_count: 0..DISPATCH_SLOTS;
  delivered: count_t;   -- packets applied or refused, in order

  -- responses: ERROR at the verdict, ACK and REFUSED at dispatch
  responses: array [class_t] of array [0..RESPONSE_SLOTS - 1] of response_t;
  response_count: array [class_t] of 0..RESPONSE_SLOTS;

-- Queue helpers; freed slots are undefined to keep the state space small

procedure push_wire(seq: seq_t);
begin
  wire[wire_count].seq := seq;
  wire[wire_count].corrupt := false;
  wire_count := wire_count + 1;
end;

procedure pop_wire();
begin
  for i: 0..WIRE_SLOTS - 2 do
    if i + 1 < wire_count then
      wire[i] := wire[i + 1];
    else
      undefine wire[i];
    endif;
  endfor;
  undefine wire[WIRE_SLOTS - 1];
  wire_count := wire_count - 1;
end;

procedure pop_decode();
begin
  for i: 0..DECODE_SLOTS - 2 do
    if i + 1 < decode_count then
      decode[i] := decode[i + 1];
    else
      undefine decode[i];
    endif;
  endfor;
  undefine decode[DECODE_SLOTS - 1];
  decode_count := decode_count - 1;
end;

procedure pop_dispatch();
begin
  for i: 0..DISPATCH_SLOTS - 2 do
    if i + 1 < dispatch_count then
      dispatch[i] := dispatch[i + 1];
    else
      undefine dispatch[i];
    endif;
  endfor;
  undefine dispatch[DISPATCH_SLOTS - 1];
  dispatch_count := dispatch_count - 1;
end;

procedure push_error(class: class_t; cause: cause_t; seq: seq_t; has_seq: boolean);
var slot: 0..RESPONSE_SLOTS - 1;
begin
  slot := response_count[class];
  responses[class][slot].kind := ERROR_RESPONSE;
  responses[class][slot].cause := cause;
  if has_seq then
    responses[class][slot].seq := seq;
  else
    undefine responses[class][slot].seq;
  endif;
  responses[class][slot].expected := expected;
  response_count[class] := response_count[class] + 1;
end;

procedure push_ack(seq: seq_t);
var slot: 0..RESPONSE_SLOTS - 1;
begin
  slot := response_count[DISPATCH_CLASS];
  responses[DISPATCH_CLASS][slot].kind := ACK_RESPONSE;
  undefine responses[DISPATCH_CLASS][slot].cause;
  responses[DISPATCH_CLASS][slot].seq := seq;
  undefine responses[DISPATCH_CLASS][slot].expected;
  response_count[DISPATCH_CLASS] := response_count[DISPATCH_CLASS] + 1;
end;

procedure pop_response(class: class_t);
begin
  for i: 0..RESPONSE_SLOTS - 2 do
    if i + 1 < response_count[class] then
      responses[class][i] := responses[class][i + 1];
    else
      undefine responses[class][i];
    endif;
  endfor;
  undefine responses[class][RESPONSE_SLOTS - 1];
  response_count[class] := response_count[class] - 1;
end;

-- Everything before this number is known to be accepted
procedure advance_base(known: count_t);
begin
  if known > base then
    base := known;
  endif;
  if next < base then
    next := base;
  endif;
end;

procedure reset_all();
begin
  base := 0;
  next := 0;
  sent_high := 0;
  undefine wire;
  wire_count := 0;
  hunting := false;
  undefine decode;
  decode_count := 0;
  expected := 0;
  undefine dispatch;
  dispatch_count := 0;
  delivered := 0;
  undefine responses;
  for class: class_t do
    response_count[class] := 0;
  endfor;
end;

startstate "reset"
begin
  reset_all();
end;

-- Sender

rule "send"
  next < NUM_PACKETS & next < base + WINDOW & wire_count < WIRE_SLOTS
==>
begin
  push_wire(next);
  next := next + 1;
  if next > sent_high then
    sent_high := next;
  endif;
end;

-- A timeout may fire at any time, also while responses are on the way
rule "timeout"
  base < next
==>
begin
  next := base;
end;

ruleset class: class_t do
  rule "take response"
    response_count[class] > 0
  ==>
  var response: response_t;
  begin
    response := responses[class][0];
    pop_response(class);
    if response.kind = ACK_RESPONSE | response.cause = REFUSED then
      -- applied or refused: consumed, never a request to go back
      if response.seq >= sent_high then
        error "response for a packet never sent";
      endif;
      advance_base(response.seq + 1);
    else
      if response.expected > sent_high then
        error "receiver expects a packet never sent";
      endif;
      advance_base(response.expected);
      if response.expected = base & response.expected < next then
        next := response.expected;
      endif;
    endif;
  end;

  -- A response that fails its own CRC is discarded by the host
  rule "lose response"
    response_count[class] > 0
  ==>
  begin
    pop_response(class);
  end;
endruleset;

-- Wire

rule "corrupt body"
  wire_count > 0 & !wire[0].corrupt
==>
begin
  wire[0].corrupt := true;
end;

rule "corrupt header"
  wire_count > 0
==>
begin
  pop_wire();
  hunting := true;
end;

-- Framer: header check, then the decoder in packet order

rule "header check"
  wire_count > 0 & decode_count < DECODE_SLOTS
==>
begin
  decode[decode_count].seq := wire[0].seq;
  decode[decode_count].corrupt := wire[0].corrupt;
  decode[decode_count].hunt := hunting;
  decode_count := decode_count + 1;
  hunting := false;
  pop_wire();
end;

-- The lost header is reported at the verdict stage, ahead of the packet
-- that resynchronized the framer
rule "report hunt"
  decode_count > 0 & decode[0].hunt & response_count[VERDICT_CLASS] < RESPONSE_SLOTS
==>
begin
  push_error(VERDICT_CLASS, HEADER, 0, false);
  decode[0].hunt := false;
end;

-- Sequence number compared with the committed expected number; the buffer
-- commits an accepted packet and rolls back every other one
rule "verdict"
  decode_count > 0 & !decode[0].hunt
  & response_count[VERDICT_CLASS] < RESPONSE_SLOTS
  & dispatch_count < DISPATCH_SLOTS
==>
var packet: decode_packet_t;
begin
  packet := decode[0];
  pop_decode();
  if packet.corrupt then
    push_error(VERDICT_CLASS, CRC, packet.seq, true);
  elsif packet.seq != expected then
    push_error(VERDICT_CLASS, SEQ, packet.seq, true);
  else
    dispatch[dispatch_count] := packet.seq;
    dispatch_count := dispatch_count + 1;
    expected := expected + 1;
  endif;
end;

-- Dispatcher: apply or refuse the head packet, each exactly once

rule "apply"
  dispatch_count > 0 & response_count[DISPATCH_CLASS] < RESPONSE_SLOTS
==>
begin
  if dispatch[0] != delivered then
    error "packet applied out of order or twice";
  endif;
  push_ack(dispatch[0]);
  delivered := delivered + 1;
  pop_dispatch();
end;

rule "refuse"
  dispatch_count > 0 & response_count[DISPATCH_CLASS] < RESPONSE_SLOTS
==>
begin
  if dispatch[0] != delivered then
    error "packet refused out of order or twice";
  endif;
  push_error(DISPATCH_CLASS, REFUSED, dispatch[0], true);
  delivered := delivered + 1;
  pop_dispatch();
end;

-- All packets known to be accepted and the link idle: start again

rule "finish"
  base = NUM_PACKETS & wire_count = 0 & decode_count = 0 & dispatch_count = 0
  & response_count[VERDICT_CLASS] = 0 & response_count[DISPATCH_CLASS] = 0
==>
begin
  if delivered != NUM_PACKETS then
    error "finished without delivering every packet";
  endif;
  reset_all();
end;

invariant "committed packets are in order"
  forall i: 0..DISPATCH_SLOTS - 1 do
    i < dispatch_count -> dispatch[i] = delivered + i
  endforall;

invariant "committed count matches"
  expected = delivered + dispatch_count;

invariant "sender never ahead of the receiver"
  base <= expected;

invariant "window"
  next <= base + WINDOW & sent_high <= NUM_PACKETS;
