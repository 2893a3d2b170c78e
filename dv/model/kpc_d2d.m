-- Die-to-die budget exchange

const
  VAL_MAX: 2;
  TAG_MAX: 3;
  CHAN_DEPTH: 2;
  PEER_RES: 2;
  UNCAPPED: 1;

  -- 1 lets the environment settle and checks that the exchange then converges
  SETTLE: 0;

type
  Val: 0..VAL_MAX;
  Tag: 0..TAG_MAX;
  Slot: 0..CHAN_DEPTH - 1;
  Count: 0..CHAN_DEPTH;
  Kind: enum { GRANT, REPORT };
  Quiet: enum { Q_NONE, Q_CAPPED, Q_UNCAPPED };

  Msg: record
    kind: Kind;
    tag: Tag;
    val: Val;
  end;

  Chan: record
    count: Count;
    slot: array [Slot] of Msg;
  end;

var
  -- environment and management
  socket: Val;
  split: Val;
  link: boolean;
  quiet: Quiet;
  to_sec: Chan;
  to_pri: Chan;

  -- windows in which the safety rule is excused
  fall_open: boolean;
  uncap_open: boolean;
  uncap_heard: boolean;
  stale_reports: Count;

  -- primary
  p_active: boolean;
  p_capped: boolean;
  p_res: Val;
  p_valid: boolean;
  p_rtag: Tag;
  p_out_v: boolean;
  p_out: Msg;
  p_buf_v: boolean;
  p_raise: boolean;
  p_res_pub: Val;

  -- secondary
  s_active: boolean;
  s_cap: boolean;
  s_bounded: boolean;
  s_capped: boolean;
  s_pub: Val;
  s_busy: boolean;
  s_run: Val;
  s_latest: Val;
  s_tag: Tag;
  s_cut: boolean;
  s_buf_v: boolean;

function max2(a: Val; b: Val): Val;
begin
  if a > b then return a; else return b; endif;
end;

function sat_sub(a: Val; b: Val): Val;
begin
  if a > b then return a - b; else return 0; endif;
end;

function tag_sub(t: Tag; d: Tag): Tag;
begin
  return (t + TAG_MAX + 1 - d) % (TAG_MAX + 1);
end;

-- most the secondary's own budgets allow
function s_in_force(): Val;
begin
  if s_busy then return max2(s_pub, s_run); else return s_pub; endif;
end;

function s_holding(): Val;
begin
  return max2(s_in_force(), s_latest);
end;

function s_reported(): Val;
begin
  if s_bounded then return s_holding(); else return max2(s_holding(), UNCAPPED); endif;
end;

-- what the safety rule counts for the secondary
function s_use(): Val;
begin
  if s_bounded then return s_in_force(); else return UNCAPPED; endif;
end;

-- largest limit the primary may be using
function p_in_force(): Val;
begin
  return sat_sub(socket, p_res_pub);
end;

-- reservation read by the primary allocation in force
function p_res_in_force(): Val;
begin
  if p_capped then return p_res_pub; else return VAL_MAX; endif;
end;

function p_needs_grant(): boolean;
begin
  if p_out_v then return p_out.val != split; else return p_raise | split != p_res; endif;
end;

procedure chan_clear(var c: Chan);
begin
  c.count := 0;
  undefine c.slot;
end;

procedure chan_push(var c: Chan; m: Msg);
begin
  assert c.count < CHAN_DEPTH "push into a full channel";
  c.slot[c.count] := m;
  c.count := c.count + 1;
end;

procedure chan_pop(var c: Chan);
begin
  for j: Slot do
    if j + 1 < c.count then
      c.slot[j] := c.slot[j + 1];
    endif;
  endfor;
  c.count := c.count - 1;
  undefine c.slot[c.count];
end;

-- Move waiting messages into free channel slots
procedure p_transmit();
begin
  if link & p_buf_v & to_sec.count < CHAN_DEPTH then
    chan_push(to_sec, p_out);
    p_buf_v := false;
  endif;
end;

procedure s_transmit();
var m: Msg;
begin
  if link & s_buf_v & to_pri.count < CHAN_DEPTH then
    m.kind := REPORT;
    m.tag := s_tag;
    m.val := s_reported();
    chan_push(to_pri, m);
    s_buf_v := false;
  endif;
end;

function p_copy_in_flight(): boolean;
begin
  return exists i: Slot do i < to_sec.count & to_sec.slot[i].tag = p_out.tag endexists;
end;

procedure close_uncap_window();
begin
  uncap_open := false;
  undefine uncap_heard;
  stale_reports := 0;
end;

-- Keep every tag relative to the primary's latest tag, which is 0
procedure shift_tags(d: Tag);
begin
  s_tag := tag_sub(s_tag, d);
  if !isundefined(p_rtag) then
    p_rtag := tag_sub(p_rtag, d);
  endif;
  if p_out_v then
    p_out.tag := tag_sub(p_out.tag, d);
  endif;
  for i: Slot do
    if i < to_sec.count then
      to_sec.slot[i].tag := tag_sub(to_sec.slot[i].tag, d);
    endif;
    if i < to_pri.count then
      to_pri.slot[i].tag := tag_sub(to_pri.slot[i].tag, d);
    endif;
  endfor;
end;

procedure p_queue_grant(g: Val);
begin
  assert p_valid "grant queued while peer claims are invalid";
  p_raise := false;
  shift_tags(1);
  p_out.kind := GRANT;
  p_out.tag := 0;
  p_out.val := g;
  p_out_v := true;
  p_buf_v := true;
  p_transmit();
end;

procedure p_forget_grant();
begin
  p_raise := false;
  p_out_v := false;
  undefine p_out;
  p_buf_v := false;
end;

-- Link-down as both dies see it
procedure link_fall();
begin
  link := false;
  chan_clear(to_sec);
  chan_clear(to_pri);
  p_buf_v := false;
  s_buf_v := false;
  if uncap_open then
    uncap_heard := true;
    stale_reports := 0;
  endif;
  if p_active then
    p_res := max2(p_res, PEER_RES);
    p_valid := false;
    undefine p_rtag;
    p_forget_grant();
  endif;
end;

procedure p_reset();
begin
  p_active := false;
  p_capped := false;
  p_res := PEER_RES;
  p_valid := false;
  undefine p_rtag;
  p_forget_grant();
  undefine p_res_pub;
end;

procedure s_reset();
begin
  s_active := false;
  s_cap := false;
  s_bounded := false;
  s_capped := false;
  s_pub := 0;
  s_busy := false;
  undefine s_run;
  s_latest := 0;
  s_tag := 0;
  s_cut := false;
  s_buf_v := false;
end;

-- Start with both dies just out of reset

ruleset s0: Val do
  startstate "power on"
  begin
    socket := s0;
    split := 0;
    link := false;
    quiet := Q_NONE;
    chan_clear(to_sec);
    chan_clear(to_pri);
    fall_open := false;
    close_uncap_window();
    p_reset();
    s_reset();
  end;
endruleset;

-- Environment and management

ruleset s1: Val; g: Val do
  rule "socket limit changes"
    quiet = Q_NONE & s1 != socket & g <= s1
  ==>
  begin
    if s1 < socket then
      fall_open := true;
    endif;
    socket := s1;
    split := g;
  end;
endruleset;

ruleset g: Val do
  rule "claims change the split"
    quiet = Q_NONE & g != split & g <= socket
  ==>
  begin
    split := g;
  end;
endruleset;

rule "link down"
  quiet = Q_NONE & link
==>
begin
  link_fall();
end;

rule "link up"
  !link
==>
begin
  link := true;
  s_buf_v := s_active;
  s_transmit();
end;

rule "grant lost"
  quiet = Q_NONE & to_sec.count > 0
==>
begin
  chan_pop(to_sec);
  p_transmit();
end;

rule "report lost"
  quiet = Q_NONE & to_pri.count > 0
==>
begin
  if stale_reports > 0 then
    stale_reports := stale_reports - 1;
  endif;
  chan_pop(to_pri);
  s_transmit();
end;

rule "primary reset"
  quiet = Q_NONE
==>
begin
  p_reset();
  link_fall();
end;

rule "secondary reset"
  quiet = Q_NONE
==>
begin
  s_reset();
  link_fall();
end;

rule "primary role active"
  !p_active
==>
begin
  p_active := true;
  p_res := PEER_RES;
  p_valid := false;
end;

rule "secondary role active"
  !s_active
==>
begin
  s_active := true;
  s_buf_v := link;
  s_transmit();
end;

rule "secondary capping enabled"
  s_active & !s_cap & quiet != Q_UNCAPPED
==>
begin
  s_cap := true;
  s_buf_v := link;
  s_transmit();
end;

rule "secondary capping disabled"
  s_active & s_cap & quiet = Q_NONE
==>
begin
  s_cap := false;
  s_bounded := false;
  s_cut := false;
  s_buf_v := link;
  s_transmit();
  uncap_open := true;
  uncap_heard := false;
  stale_reports := to_pri.count;
end;

rule "environment settles with secondary capping"
  SETTLE = 1 & quiet = Q_NONE
==>
begin
  quiet := Q_CAPPED;
end;

rule "environment settles with secondary uncapped"
  SETTLE = 1 & quiet = Q_NONE & !s_cap
==>
begin
  quiet := Q_UNCAPPED;
end;

-- Primary

-- Boundary and publish in one step
rule "primary allocation"
  p_active
==>
begin
  p_res_pub := p_res;
  p_capped := true;
  if fall_open & p_res >= s_use() & p_res <= socket then
    fall_open := false;
  endif;
  if uncap_open & p_res >= s_use() & uncap_heard then
    close_uncap_window();
  endif;
end;

rule "primary raises the reservation"
  p_active & link & p_valid & p_needs_grant() & split > p_res
==>
begin
  p_res := split;
  p_raise := true;
end;

rule "primary sends a grant"
  p_active & link & p_valid & p_needs_grant() & split <= p_res &
  split <= p_res_in_force() & p_rtag != 1
==>
begin
  p_queue_grant(split);
end;

rule "primary resends"
  p_active & link & p_valid & p_out_v & !p_buf_v & !p_copy_in_flight()
==>
begin
  p_buf_v := true;
  p_transmit();
end;

rule "primary receives"
  link & to_pri.count > 0
==>
var m: Msg;
begin
  m := to_pri.slot[0];
  chan_pop(to_pri);
  s_transmit();
  if m.kind != REPORT then
    error "primary received a grant";
  endif;
  if uncap_open then
    if stale_reports > 0 then
      stale_reports := stale_reports - 1;
    else
      uncap_heard := true;
    endif;
  endif;
  if p_active then
    if !p_valid then
      p_res := m.val;
      shift_tags(m.tag);
      m.tag := 0;
      p_valid := true;
    elsif p_out_v & m.tag = p_out.tag & m.val = p_out.val then
      p_res := m.val;
      p_forget_grant();
    elsif p_out_v then
      p_res := max2(m.val, p_res);
    else
      p_res := m.val;
    endif;
    p_rtag := m.tag;
  endif;
end;

-- Secondary

rule "secondary boundary"
  s_active & s_cap & !s_busy
==>
begin
  s_busy := true;
  s_run := s_latest;
  s_cut := false;
end;

rule "secondary boundary with capping disabled"
  s_active & !s_cap
==>
begin
  s_buf_v := link;
  s_transmit();
end;

rule "secondary starts a cut"
  s_active & s_cap & s_cut & !s_busy
==>
begin
  s_busy := true;
  s_run := s_latest;
  s_cut := false;
end;

rule "secondary publish"
  s_busy
==>
begin
  s_busy := false;
  s_pub := s_run;
  undefine s_run;
  if s_cap then
    s_bounded := true;
    s_capped := true;
  endif;
  s_buf_v := link;
  s_transmit();
end;


rule "secondary receives"
  link & to_sec.count > 0
==>
var m: Msg;
begin
  m := to_sec.slot[0];
  chan_pop(to_sec);
  p_transmit();
  if m.kind != GRANT then
    error "secondary received a report";
  endif;
  if s_active then
    s_latest := m.val;
    s_tag := m.tag;
    s_cut := s_cap & m.val < s_in_force();
    s_buf_v := true;
    s_transmit();
  endif;
end;

-- Properties

invariant "limits in force within the socket limit"
  (p_active & p_capped & s_capped & !fall_open & !uncap_open) ->
    (s_bounded -> p_in_force() + s_use() <= socket) &
    (!s_bounded -> (p_in_force() + UNCAPPED <= socket | p_in_force() = 0));

invariant "reservation covers every grant the secondary may take"
  p_active ->
    (p_res >= s_holding() &
     (p_out_v -> p_res >= p_out.val) &
     (forall i: Slot do i < to_sec.count -> p_res >= to_sec.slot[i].val endforall));

invariant "one grant outstanding, and only it waits to be sent"
  p_buf_v -> p_out_v;

invariant "grants in flight with one tag carry one value"
  forall i: Slot do
    i < to_sec.count & p_out_v & to_sec.slot[i].tag = p_out.tag ->
      to_sec.slot[i].val = p_out.val
  endforall;

invariant "no grant while peer claims are invalid"
  !p_valid -> (!p_out_v & !p_buf_v & to_sec.count = 0);

liveness "exchange settles"
  SETTLE = 0 |
  (quiet = Q_CAPPED & p_active & s_active & s_bounded & link & p_valid &
   !p_out_v & !s_buf_v & to_sec.count = 0 & to_pri.count = 0 &
   p_res = s_holding() & p_res = split & !fall_open & !uncap_open) |
  (quiet = Q_UNCAPPED & p_active & s_active & link & p_valid &
   p_res >= UNCAPPED & !uncap_open);

cover "cut runs" s_busy & s_run < s_pub;
cover "grant replaced in flight" p_out_v & to_sec.count > 0 & to_sec.slot[0].tag != p_out.tag;
cover "grant held back by the tag window" p_out_v & p_needs_grant() & p_rtag = 1;
cover "raise waits for a publish" p_valid & p_needs_grant() & split <= p_res & split > p_res_in_force();
cover "fall window open while a cut runs" fall_open & s_busy & s_run < s_pub;
cover "primary at 0 under the peer reservation" p_capped & p_res_pub = PEER_RES;
