-- CONSTANTS

const
  SeqSize   : 6;   -- sequence space, a multiple of Slots above twice the window
  Slots     : 2;   -- replay RAM flit slots, slot is the low sequence bits
  Window    : 2;   -- equal to Slots, as in the RTL
  Beats     : 2;   -- beats per flit
  TagSize   : 4;   -- flit tags of the data check, not a divisor of SeqSize
  NakBound  : 1;   -- Beats - 1, unstalled cycles between a restart and its replay pick

  -- pipeline rules, all true in the specified design
  RestartWins     : true;  -- a restart overrides the pick increment of the same cycle
  AckMovesPointer : true;  -- an ack beyond the replay pointer moves it
  DrainOnRetrain  : true;  -- RAM writes of a numbered new flit finish during a retrain

-- TYPES

type
  Seq     : 0..SeqSize-1;
  Span    : 0..SeqSize-1;
  Slot    : 0..Slots-1;
  Beat    : 0..Beats-1;
  Tag     : 0..TagSize-1;
  Wait    : 0..NakBound;

  FlitKind : enum { F_NEW, F_REPLAY, F_IDLE };
  HdrKind  : enum { H_ACK, H_NAK, H_WORD };  -- header ack, header nak, nak word

  Stage : record
    valid : boolean;
    kind  : FlitKind;
    seq   : Seq;
    beat  : Beat;
    tag   : Tag;       -- new beat data in A, output data in R
  end;

  Event : record
    valid  : boolean;
    kind   : HdrKind;
    seq    : Seq;
    passed : boolean;  -- already passed by a nak word
  end;

var
  -- replay state
  next    : Seq;
  oldest  : Seq;
  rp      : Seq;       -- replay pointer, equal to next when not replaying
  guard   : boolean;
  from    : Seq;
  hdrwait : boolean;   -- the header in hdrin has waited one cycle

  -- pipeline
  nakin   : Event;     -- input register, nak word
  hdrin   : Event;     -- input register, flit header after CRC
  tmoin   : boolean;   -- input register, replay timeout
  pick    : Stage;     -- flit in progress, beat about to enter A
  access  : Stage;     -- RAM access
  output  : Stage;     -- beat offered downstream
  ram     : array [Slot] of array [Beat] of Tag;

  -- peer receiver
  rxexp   : Seq;
  rxnak   : boolean;
  rxflit  : Stage;     -- flit being collected, tag of beat 0
  rxtorn  : boolean;   -- beats of the flit disagree
  rxword  : boolean;   -- nak word waiting for the lanes
  ret     : array [0..1] of Event;  -- return path, a nak word may pass one header

  -- checker
  txtag   : Tag;
  wanttag : Tag;
  lat     : Wait;
  laton   : boolean;
  latseq  : Seq;

-- HELPERS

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

function stale(a : Seq) : boolean;
begin
  return dist(a, oldest) >= 1 & dist(a, oldest) <= Window;
end;

function slot(s : Seq) : Slot;
begin
  return s % Slots;
end;

-- a retired slot reads as undefined, which the peer may drop as a duplicate but never accept
procedure retire(a : Seq);
var s : Seq;
begin
  s := oldest;
  while s != a do
    undefine ram[slot(s)];
    s := inc(s);
  endwhile;
  oldest := a;
end;

procedure clear_stage(var st : Stage);
begin
  undefine st;
  st.valid := false;
end;

procedure clear_event(var ev : Event);
begin
  undefine ev;
  ev.valid := false;
end;

-- PEER RECEIVER

procedure receive_beat(st : Stage);
begin
  if st.beat = 0 then
    if rxflit.valid then
      error "flit cut short";
    endif;
    rxflit := st;
    rxtorn := false;
  else
    if !rxflit.valid | rxflit.seq != st.seq | rxflit.kind != st.kind |
       rxflit.beat + 1 != st.beat then
      error "beats of two flits interleaved";
    endif;
    if st.kind != F_IDLE then
      if isundefined(st.tag) | isundefined(rxflit.tag) then
        rxtorn := true;
      elsif st.tag != rxflit.tag then
        rxtorn := true;
      endif;
    endif;
    rxflit.beat := st.beat;
  endif;
end;

procedure judge(good : boolean);
var ahead : Span;
var behind : Span;
begin
  if good then
    ahead := dist(rxexp, rxflit.seq);
    behind := dist(rxflit.seq, rxexp);
    if ahead = 0 then
      if rxflit.kind != F_IDLE then
        if rxtorn | isundefined(rxflit.tag) then
          error "accepted flit read from a retired or unwritten slot";
        elsif rxflit.tag != wanttag then
          error "accepted flit carries another flit's data";
        endif;
        wanttag := (wanttag + 1) % TagSize;
        rxexp := inc(rxexp);
        rxnak := false;
        rxword := false;
      endif;
    elsif behind <= Window then
      -- duplicate
    elsif ahead <= Window then
      if !rxnak then
        rxnak := true;
        rxword := true;
      endif;
    else
      error "flit sequence outside the window";
    endif;
  endif;
  clear_stage(rxflit);
  rxtorn := false;
end;

-- START

startstate "link up"
begin
  next := 0;
  oldest := 0;
  rp := 0;
  guard := false;
  undefine from;
  hdrwait := false;
  clear_event(nakin);
  clear_event(hdrin);
  tmoin := false;
  clear_stage(pick);
  clear_stage(access);
  clear_stage(output);
  undefine ram;
  rxexp := 0;
  rxnak := false;
  clear_stage(rxflit);
  rxtorn := false;
  clear_event(ret[0]);
  clear_event(ret[1]);
  rxword := false;
  txtag := 0;
  wanttag := 0;
  lat := 0;
  laton := false;
  undefine latseq;
end;

-- CLOCK

ruleset ready : boolean; offer : boolean; good : boolean do
  rule "clock"
    true
  ==>
  var stall    : boolean;
  var boundary : boolean;
  var restart  : boolean;
  var rseq     : Seq;
  var ack      : boolean;
  var aseq     : Seq;
  var base     : Seq;
  var chosen   : Stage;
  var picked   : boolean;
  var newnext  : Seq;
  var newrp    : Seq;
  begin
    stall := output.valid & !ready;

    -- K: apply the registered ack, nak or timeout, a header waits behind the other two
    restart := false;
    ack := false;
    undefine rseq;
    undefine aseq;
    if nakin.valid then
      if !stale(nakin.seq) then
        if !within(nakin.seq, oldest, next) | nakin.seq = next then
          error "nak word outside the replay window";
        endif;
        ack := true;
        aseq := nakin.seq;
        if !(guard & from = nakin.seq) then
          restart := true;
          rseq := nakin.seq;
        endif;
      endif;
    elsif tmoin then
      if oldest != next then
        restart := true;
        rseq := oldest;
      endif;
    elsif hdrin.valid then
      if !stale(hdrin.seq) then
        if !within(hdrin.seq, oldest, next) | (hdrin.kind = H_NAK & hdrin.seq = next) then
          error "header ack outside the replay window";
        endif;
        ack := true;
        aseq := hdrin.seq;
        if hdrin.kind = H_NAK & !(guard & from = hdrin.seq) then
          restart := true;
          rseq := hdrin.seq;
        endif;
      endif;
    endif;
    -- A second wait drops the header, which the model already allows as a lost item. Untimed expiries in
    -- every cycle would otherwise hold it until it aliases into the small sequence space.
    if (nakin.valid | tmoin) & hdrin.valid & !hdrwait then
      hdrwait := true;
    else
      clear_event(hdrin);
      hdrwait := false;
    endif;
    clear_event(nakin);
    tmoin := false;

    -- P: pick at a flit boundary from registered pointers
    boundary := !stall & (!pick.valid | pick.beat = Beats - 1);
    picked := false;
    undefine chosen;
    chosen.valid := false;
    if boundary then
      chosen.valid := true;
      chosen.beat := 0;
      if rp != next then
        chosen.kind := F_REPLAY;
        chosen.seq := rp;
        picked := true;
      elsif offer & dist(oldest, next) < Window then
        chosen.kind := F_NEW;
        chosen.seq := next;
        chosen.tag := txtag;
        picked := true;
      else
        chosen.kind := F_IDLE;
        chosen.seq := rp;
      endif;
    endif;

    -- pointer merge, a restart wins over the pick increment
    newnext := next;
    base := rp;
    if picked then
      base := inc(rp);
      if chosen.kind = F_NEW then
        newnext := inc(next);
        txtag := (txtag + 1) % TagSize;
      endif;
    endif;
    if restart & (RestartWins | !picked) then
      newrp := rseq;
      guard := true;
      from := rseq;
    elsif ack & AckMovesPointer & dist(oldest, aseq) > dist(oldest, base) then
      newrp := aseq;
    else
      newrp := base;
    endif;

    -- R: beat leaves downstream
    if output.valid & ready then
      if output.beat = 0 & output.kind = F_REPLAY then
        laton := false;
      endif;
      receive_beat(output);
      if output.beat = Beats - 1 then
        judge(good);
      endif;
    endif;

    if ack then
      retire(aseq);
    endif;

    -- A to R, and the one RAM access
    if !stall then
      if access.valid then
        output := access;
        if access.kind = F_NEW then
          ram[slot(access.seq)][access.beat] := access.tag;
        elsif access.kind = F_REPLAY then
          if isundefined(ram[slot(access.seq)][access.beat]) then
            undefine output.tag;
          else
            output.tag := ram[slot(access.seq)][access.beat];
          endif;
        endif;
      else
        clear_stage(output);
      endif;
    endif;

    -- P to A
    if !stall then
      if pick.valid then
        access := pick;
        if pick.kind = F_IDLE then
          undefine access.tag;
        endif;
        if pick.beat = Beats - 1 then
          clear_stage(pick);
        else
          pick.beat := pick.beat + 1;
        endif;
      else
        clear_stage(access);
      endif;
      if chosen.valid then
        pick := chosen;
      endif;
    endif;

    next := newnext;
    rp := newrp;

    -- restart latency, counted in cycles without a stall
    if restart then
      laton := true;
      lat := 0;
      latseq := rseq;
    elsif laton & ((picked & chosen.kind = F_REPLAY & chosen.seq = latseq) |
                   oldest = next | !within(latseq, oldest, next)) then
      laton := false;
      lat := 0;
      undefine latseq;
    elsif laton & !stall then
      if lat = NakBound then
        error "replay not picked in time after a restart";
      endif;
      lat := lat + 1;
    endif;
  end;
end;

-- PEER AND RETURN PATH

procedure ret_push(ev : Event);
begin
  if !ret[0].valid then
    ret[0] := ev;
  else
    ret[1] := ev;
  endif;
end;

procedure ret_pop();
begin
  ret[0] := ret[1];
  clear_event(ret[1]);
end;

rule "peer sends a header"
  !ret[0].valid
==>
var ev : Event;
begin
  ev.valid := true;
  ev.kind := rxnak ? H_NAK : H_ACK;
  ev.seq := rxexp;
  ev.passed := false;
  ret_push(ev);
end;

ruleset overtake : boolean do
  rule "peer sends a nak word"
    rxword & !ret[1].valid &
    (overtake -> ret[0].valid & ret[0].kind != H_WORD & !ret[0].passed)
  ==>
  var ev : Event;
  begin
    ev.valid := true;
    ev.kind := H_WORD;
    ev.seq := rxexp;
    ev.passed := false;
    if overtake then
      ret[1] := ret[0];
      ret[1].passed := true;
      ret[0] := ev;
    else
      ret_push(ev);
    endif;
    rxword := false;
  end;
end;

rule "peer nak timer"
  rxnak & !rxword
==>
begin
  rxword := true;
end;

rule "return item lost"
  ret[0].valid
==>
begin
  ret_pop();
end;

-- A newer header replaces a waiting one. Two headers registered in one cycle are the same as the first
-- one lost.
rule "return item registered"
  ret[0].valid & (ret[0].kind = H_WORD -> !nakin.valid)
==>
begin
  if ret[0].kind = H_WORD then
    nakin := ret[0];
  else
    hdrin := ret[0];
    hdrwait := false;
  endif;
  undefine nakin.passed;
  undefine hdrin.passed;
  ret_pop();
end;

rule "replay timer expires"
  oldest != next & !tmoin
==>
begin
  tmoin := true;
end;

rule "round trip passes after restart"
  guard
==>
begin
  guard := false;
  undefine from;
end;

-- warm retrain, the lanes drop the flit in progress, the peer's expected sequence restarts transmission
-- and the RAM writes of a new flit already numbered run to the end while the link trains. The link-up
-- restart sets the guard like any other restart. It is applied here in one step, before any pick,
-- because the send path picks nothing and sends no up flag until the restart has reached the pointer.
rule "warm retrain"
  true
==>
begin
  if !within(rxexp, oldest, next) then
    error "peer expected sequence outside the replay window";
  endif;
  if DrainOnRetrain & access.valid & access.kind = F_NEW then
    ram[slot(access.seq)][access.beat] := access.tag;
  endif;
  if DrainOnRetrain & pick.valid & pick.kind = F_NEW then
    for b : Beat do
      if b >= pick.beat then
        ram[slot(pick.seq)][b] := pick.tag;
      endif;
    endfor;
  endif;
  clear_stage(pick);
  clear_stage(access);
  clear_stage(output);
  clear_event(nakin);
  clear_event(hdrin);
  tmoin := false;
  clear_event(ret[0]);
  clear_event(ret[1]);
  rxword := false;
  clear_stage(rxflit);
  rxtorn := false;
  rxnak := false;
  guard := false;
  undefine from;
  hdrwait := false;
  laton := false;
  lat := 0;
  undefine latseq;
  retire(rxexp);
  rp := rxexp;
  if rxexp != next then
    guard := true;
    from := rxexp;
  endif;
end;

-- PROPERTIES

invariant "pointers ordered"
  dist(oldest, next) <= Window & dist(oldest, rp) <= dist(oldest, next);

invariant "receiver inside the window"
  within(rxexp, oldest, next);

liveness "every flit can be acked"
  oldest = next & !laton;

-- COVERAGE

cover "replay across the sequence wrap"
  rp != next & rp > next & pick.valid & pick.kind = F_REPLAY;

cover "nak word registered with a header"
  nakin.valid & hdrin.valid;

cover "window full"
  dist(oldest, next) = Window;
