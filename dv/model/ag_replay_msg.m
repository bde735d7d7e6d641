-- CONSTANTS

const
  SeqSize   : 8;   -- wraps every eight payload flits
  Window    : 3;   -- unacked payload flits, below SeqSize / 2
  Credits   : 1;   -- receive entries each die advertises
  LaneDepth : 2;   -- one flit in flight each way, and a nak word beside it
  TagSize   : 3;   -- message tags of the delivery check, prime to SeqSize
  MsgDie    : 0;   -- die that sends messages, its peer returns credits

  -- link-up rules, both true in the adopted design
  ColdAtTrain : true;  -- both dies take the cold decision from both train-request flags
  ColdUntilUp : true;  -- cold flag held until a good flit with the up flag arrives

  -- replay rules, both true in the adopted design
  NakWithdrawn : true;  -- a nak word not yet sent is dropped when the expected flit arrives
  StaleIgnored : true;  -- acks and naks behind the oldest unacked flit are ignored

-- TYPES

type
  Die     : 0..1;
  Seq     : 0..SeqSize-1;
  Span    : 0..SeqSize-1;
  Count   : 0..Credits;
  Tag     : 0..TagSize-1;
  Fill    : 0..LaneDepth;
  Slot    : 0..LaneDepth-1;

  LinkState : enum { L_REQ, L_WAIT, L_UP };
  ItemKind  : enum { I_PAYLOAD, I_IDLE, I_NAK };
  AckKind   : enum { A_NONE, A_ACK, A_NAK };

  Item : record
    kind    : ItemKind;
    seq     : Seq;      -- flit sequence, or the sequence of a nak word
    ackkind : AckKind;
    ackseq  : Seq;      -- sender's expected sequence
    up      : boolean;
    hasmsg  : boolean;
    tag     : Tag;
    credit  : Count;    -- credit return in the header
    passed  : boolean;  -- a nak word went ahead of it
  end;

  Entry : record
    hasmsg : boolean;
    tag    : Tag;
    credit : Count;
  end;

  LinkUp : record
    expected : Seq;
    cold     : boolean;
  end;

  DieState : record
    link       : LinkState;
    cold       : boolean;   -- own cold flag
    linkcold   : boolean;   -- current link-up is cold
    rxopen     : boolean;   -- traffic accepted

    next       : Seq;       -- next new payload sequence
    oldest     : Seq;       -- oldest unacked
    resend     : Seq;       -- next flit to send, behind next while replaying
    guard      : boolean;   -- naks for replayfrom ignored
    replayfrom : Seq;
    buffer     : array [Seq] of Entry;
    credit     : Count;

    expected   : Seq;
    naking     : boolean;
    nakword    : boolean;   -- nak word waiting for the lanes
    owed       : Count;

    txtag      : Tag;       -- checker only
    wanttag    : Tag;       -- checker only
  end;

  Lane : record
    fill : Fill;
    item : array [Slot] of Item;
  end;

  Side : record
    full : boolean;
    msg  : LinkUp;
  end;

var
  die  : array [Die] of DieState;
  lane : array [Die] of Lane;  -- lane[d] runs from d to its peer
  side : array [Die] of Side;  -- sideband from d to its peer

-- HELPERS

function peer(d : Die) : Die;
begin
  return 1 - d;
end;

function dist(a : Seq; b : Seq) : Span;
begin
  return (b + SeqSize - a) % SeqSize;
end;

function inc(a : Seq) : Seq;
begin
  return (a + 1) % SeqSize;
end;

function within(a : Seq; low : Seq; high : Seq) : boolean;
begin
  return dist(low, a) <= dist(low, high);
end;

procedure push(d : Die; it : Item);
begin
  assert lane[d].fill < LaneDepth "lane overflow";
  lane[d].item[lane[d].fill] := it;
  lane[d].fill := lane[d].fill + 1;
end;

procedure pop(d : Die);
begin
  for i : Slot do
    if i + 1 < lane[d].fill then
      lane[d].item[i] := lane[d].item[i + 1];
    endif;
  endfor;
  lane[d].fill := lane[d].fill - 1;
  undefine lane[d].item[lane[d].fill];
end;

procedure clear_lanes();
begin
  for d : Die do
    lane[d].fill := 0;
    undefine lane[d].item;
    side[d].full := false;
    undefine side[d].msg;
  endfor;
end;

procedure flush(d : Die);
begin
  die[d].next := 0;
  die[d].oldest := 0;
  die[d].resend := 0;
  die[d].guard := false;
  undefine die[d].replayfrom;
  undefine die[d].buffer;
  die[d].credit := 0;
  die[d].expected := 0;
  die[d].naking := false;
  die[d].nakword := false;
  die[d].owed := 0;

  -- The delivery check restarts with the link epoch. A flush on one die only shows up as a
  -- tag mismatch at the next delivery.
  die[d].txtag := 0;
  die[d].wanttag := 0;
end;

procedure reset_die(d : Die);
begin
  die[d].link := L_REQ;
  die[d].cold := true;
  die[d].linkcold := false;
  die[d].rxopen := false;
  flush(d);
end;

-- TRANSMIT SIDE

function header(d : Die) : Item;
var it : Item;
begin
  undefine it;
  if !die[d].rxopen then
    it.ackkind := A_NONE;
  elsif die[d].naking then
    it.ackkind := A_NAK;
    it.ackseq := die[d].expected;
  else
    it.ackkind := A_ACK;
    it.ackseq := die[d].expected;
  endif;
  it.up := die[d].link = L_UP;
  it.passed := false;
  return it;
end;

-- an ack behind oldest is stale, it was overtaken by a nak word
function stale(d : Die; a : Seq) : boolean;
begin
  return StaleIgnored & dist(a, die[d].oldest) >= 1 & dist(a, die[d].oldest) <= Window;
end;

-- cumulative ack up to a, the replay pointer never stays behind it
procedure retire(d : Die; a : Seq);
var s : Seq;
begin
  if !within(a, die[d].oldest, die[d].next) then
    error "ack outside the replay window";
  endif;
  if dist(die[d].oldest, die[d].resend) < dist(die[d].oldest, a) then
    die[d].resend := a;
  endif;
  s := die[d].oldest;
  while s != a do
    undefine die[d].buffer[s];
    s := inc(s);
  endwhile;
  die[d].oldest := a;
end;

procedure take_ack(d : Die; a : Seq);
begin
  if !stale(d, a) then
    retire(d, a);
  endif;
end;

procedure take_nak(d : Die; n : Seq);
begin
  if stale(d, n) then
    return;
  endif;
  if n = die[d].next then
    error "nak for a flit not yet sent";
  endif;
  retire(d, n);
  if !(die[d].guard & die[d].replayfrom = n) then
    die[d].resend := n;
    die[d].replayfrom := n;
    die[d].guard := true;
  endif;
end;

-- RECEIVE SIDE

procedure accept(d : Die; it : Item);
begin
  if it.hasmsg then
    if it.tag != die[d].wanttag then
      error "message delivered out of order, twice or from another link epoch";
    endif;
    die[d].wanttag := (die[d].wanttag + 1) % TagSize;
    if die[d].owed = Credits then
      error "message received without a credit";
    endif;
    die[d].owed := die[d].owed + 1;
  endif;
  if die[d].credit + it.credit > Credits then
    error "credit return counted twice";
  endif;
  die[d].credit := die[d].credit + it.credit;
  die[d].expected := inc(die[d].expected);
  die[d].naking := false;
  if NakWithdrawn then
    die[d].nakword := false;
  endif;
end;

procedure judge(d : Die; it : Item);
var ahead : Span;
var behind : Span;
begin
  ahead := dist(die[d].expected, it.seq);
  behind := dist(it.seq, die[d].expected);
  if ahead = 0 then
    if it.kind = I_PAYLOAD then
      accept(d, it);
    endif;
  elsif behind <= Window then
    -- duplicate payload, or idle flit during a deeper replay
  elsif ahead <= Window then
    if !die[d].naking then
      die[d].naking := true;
      die[d].nakword := true;
    endif;
  else
    error "flit sequence outside the window";
  endif;
end;

-- LINK-UP HANDSHAKE

procedure send_linkup(d : Die);
begin
  side[d].full := true;
  side[d].msg.expected := die[d].expected;
  side[d].msg.cold := die[d].cold;
end;

procedure take_linkup(d : Die; m : LinkUp);
begin
  if !ColdAtTrain & m.cold & !die[d].linkcold then
    flush(d);
    die[d].linkcold := true;
  endif;

  if die[d].linkcold then
    die[d].credit := Credits;
  else
    if !within(m.expected, die[d].oldest, die[d].next) then
      error "link-up expected sequence outside the replay window";
    endif;
    retire(d, m.expected);
    die[d].resend := m.expected;
    if m.expected != die[d].next then
      die[d].replayfrom := m.expected;
      die[d].guard := true;
    endif;
  endif;

  die[d].link := L_UP;
  if !ColdUntilUp then
    die[d].rxopen := true;
    die[d].cold := false;
  endif;
end;

-- START

startstate "both dies out of reset"
begin
  for d : Die do
    undefine die[d];
    reset_die(d);
  endfor;
  clear_lanes();
end;

-- RULES

ruleset d : Die do

  rule "die reset"
    true
  ==>
  begin
    reset_die(d);
  end;

  rule "retrain or link-up timeout"
    die[d].link != L_REQ
  ==>
  begin
    die[d].link := L_REQ;
    die[d].rxopen := false;
    die[d].naking := false;
    die[d].nakword := false;
    die[d].guard := false;
    undefine die[d].replayfrom;
  end;

  rule "training fails repeatedly, die goes cold"
    die[d].link = L_REQ & !die[d].cold
  ==>
  begin
    die[d].cold := true;
  end;

  rule "link-up message lost"
    side[d].full
  ==>
  begin
    side[d].full := false;
    undefine side[d].msg;
  end;

  rule "link-up message arrives"
    side[peer(d)].full
  ==>
  var m : LinkUp;
  begin
    m := side[peer(d)].msg;
    side[peer(d)].full := false;
    undefine side[peer(d)].msg;
    if die[d].link = L_WAIT then
      take_linkup(d, m);
    elsif die[d].link = L_UP then
      error "link-up message while up";
    endif;
  end;

  -- the word can pass the flit being serialized, whose ack fields count only after its CRC
  ruleset overtake : boolean do
    rule "send nak word"
      die[d].link = L_UP & die[d].nakword & lane[d].fill < LaneDepth &
      (overtake -> lane[d].fill = 1 & lane[d].item[0].kind != I_NAK &
                   !lane[d].item[0].passed)
    ==>
    var it : Item;
    begin
      undefine it;
      it.kind := I_NAK;
      it.seq := die[d].expected;
      it.passed := false;
      if overtake then
        lane[d].item[1] := lane[d].item[0];
        lane[d].item[1].passed := true;
        lane[d].item[0] := it;
        lane[d].fill := 2;
      else
        push(d, it);
      endif;
      die[d].nakword := false;
    end;
  end;

  rule "send replayed flit"
    die[d].link = L_UP & !die[d].nakword & lane[d].fill = 0 &
    die[d].resend != die[d].next
  ==>
  var it : Item;
  begin
    it := header(d);
    it.kind := I_PAYLOAD;
    it.seq := die[d].resend;
    it.hasmsg := die[d].buffer[die[d].resend].hasmsg;
    if it.hasmsg then
      it.tag := die[d].buffer[die[d].resend].tag;
    endif;
    it.credit := die[d].buffer[die[d].resend].credit;
    push(d, it);
    die[d].resend := inc(die[d].resend);
  end;

  ruleset withmsg : boolean do
    rule "send new payload flit"
      die[d].link = L_UP & !die[d].nakword & lane[d].fill = 0 &
      die[d].resend = die[d].next & dist(die[d].oldest, die[d].next) < Window &
      (withmsg ? d = MsgDie & die[d].credit > 0 : die[d].owed > 0)
    ==>
    var it : Item;
    var s : Seq;
    begin
      s := die[d].next;
      die[d].buffer[s].hasmsg := withmsg;
      if withmsg then
        die[d].buffer[s].tag := die[d].txtag;
        die[d].txtag := (die[d].txtag + 1) % TagSize;
        die[d].credit := die[d].credit - 1;
      endif;
      die[d].buffer[s].credit := die[d].owed;
      die[d].owed := 0;

      it := header(d);
      it.kind := I_PAYLOAD;
      it.seq := s;
      it.hasmsg := withmsg;
      if withmsg then
        it.tag := die[d].buffer[s].tag;
      endif;
      it.credit := die[d].buffer[s].credit;
      push(d, it);

      die[d].next := inc(s);
      die[d].resend := die[d].next;
    end;
  end;

  rule "send idle flit"
    die[d].link = L_UP & !die[d].nakword & lane[d].fill = 0 &
    die[d].resend = die[d].next
  ==>
  var it : Item;
  begin
    it := header(d);
    it.kind := I_IDLE;
    it.seq := die[d].resend;
    push(d, it);
  end;

  rule "lane item lost or corrupted"
    lane[d].fill > 0
  ==>
  begin
    pop(d);
  end;

  rule "lane item arrives"
    lane[peer(d)].fill > 0
  ==>
  var it : Item;
  begin
    it := lane[peer(d)].item[0];
    pop(peer(d));

    if die[d].link = L_UP & !die[d].rxopen & it.kind != I_NAK & it.up then
      die[d].rxopen := true;
      die[d].cold := false;
    endif;

    if die[d].link = L_UP & die[d].rxopen then
      if it.kind = I_NAK then
        take_nak(d, it.seq);
      else
        if it.ackkind = A_ACK then
          take_ack(d, it.ackseq);
        elsif it.ackkind = A_NAK then
          take_nak(d, it.ackseq);
        endif;
        judge(d, it);
      endif;
    endif;
  end;

  rule "nak timer"
    die[d].link = L_UP & die[d].naking & !die[d].nakword
  ==>
  begin
    die[d].nakword := true;
  end;

  rule "replay timeout"
    die[d].link = L_UP & die[d].oldest != die[d].next
  ==>
  begin
    die[d].resend := die[d].oldest;
    die[d].replayfrom := die[d].oldest;
    die[d].guard := true;
  end;

  -- the guard counts only while the link is up
  rule "round trip passes after replay start"
    die[d].guard & die[d].link = L_UP
  ==>
  begin
    die[d].guard := false;
    undefine die[d].replayfrom;
  end;

end;

rule "train both dies"
  die[0].link = L_REQ & die[1].link = L_REQ
==>
var cold : boolean;
begin
  cold := die[0].cold | die[1].cold;
  clear_lanes();
  for d : Die do
    if ColdAtTrain then
      die[d].linkcold := cold;
    else
      die[d].linkcold := die[d].cold;
    endif;
    if die[d].linkcold then
      flush(d);
    endif;
    die[d].link := L_WAIT;
    send_linkup(d);
  endfor;
end;

-- PROPERTIES

invariant "replay pointers ordered"
  forall d : Die do
    dist(die[d].oldest, die[d].next) <= Window &
    dist(die[d].oldest, die[d].resend) <= dist(die[d].oldest, die[d].next)
  end;

invariant "receiver inside the sender window once both are open"
  forall d : Die do
    (die[d].rxopen & die[peer(d)].rxopen) ->
      within(die[peer(d)].expected, die[d].oldest, die[d].next)
  end;

-- credits held, messages not yet accepted, entries owed and returns not yet accepted
function credits_out(d : Die) : 0..4 * Credits;
var total : 0..4 * Credits;
var s : Seq;
var p : Die;
begin
  p := peer(d);
  total := die[d].credit + die[p].owed;
  s := die[p].expected;
  while s != die[d].next do
    if die[d].buffer[s].hasmsg then
      total := total + 1;
    endif;
    s := inc(s);
  endwhile;
  s := die[d].expected;
  while s != die[p].next do
    total := total + die[p].buffer[s].credit;
    s := inc(s);
  endwhile;
  return total;
end;

invariant "credits conserved once both are open"
  forall d : Die do
    (die[d].rxopen & die[peer(d)].rxopen) -> credits_out(d) = Credits
  end;

liveness "link can drain with all credits home"
  forall d : Die do
    die[d].rxopen & die[d].credit = Credits & die[d].owed = 0 &
    die[d].oldest = die[d].next
  end;

-- COVERAGE

cover "replay across the sequence wrap"
  exists d : Die do
    die[d].link = L_UP & die[d].resend != die[d].next & die[d].resend > die[d].next
  end;

cover "retrain in the middle of a replay"
  exists d : Die do
    die[d].link = L_REQ & die[d].resend != die[d].next
  end;

cover "nak word ahead of a flit"
  exists d : Die do
    lane[d].fill = 2 & lane[d].item[0].kind = I_NAK & lane[d].item[1].passed
  end;

cover "credit return replayed"
  exists d : Die do
    die[d].link = L_UP & die[d].resend != die[d].next & die[d].buffer[die[d].resend].credit > 0
  end;
