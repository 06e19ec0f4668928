-- =============================================================================
-- sgb_ctx_messages.m : context protocol messages
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NI      : 2;      -- instruments
  NPKT    : 2;      -- packets in a run
  MAXMSG  : 3;      -- messages per packet
  NVAL    : 8;      -- state word values
  NEP     : 3;      -- partition epochs
  QD      : 2;      -- channel depth
  NWB     : 3;      -- responses awaiting their write-back
  NCOM    : 3;      -- committed versions not yet written

type
  inst_t  : 0..NI-1;
  sym_t   : 0..NI;              -- NI is a symbol without a table entry
  val_t   : 0..NVAL-1;
  ep_t    : 0..NEP-1;
  idx_t   : 0..MAXMSG;
  pkt_t   : 0..NPKT;
  tok_n_t : 0..3;
  kind_t  : enum { K_UPDATE, K_SNAPSHOT, K_CLEAR, K_READ };

  ver_t : record
    valid : boolean;
    v     : val_t;
    ep    : ep_t;
  end;

  req_t : record
    kind  : kind_t;
    sym   : sym_t;
    idx   : idx_t;
    pkt   : pkt_t;
    gap   : boolean;
    tok   : tok_n_t;            -- tokens passed before the request
    exp   : ver_t;              -- version the reference expects after the message
  end;

  rsp_t : record
    skip  : boolean;
    inst  : inst_t;
    same  : boolean;
    stale : boolean;
    eff   : ep_t;
    ver   : ver_t;
    kind  : kind_t;
    idx   : idx_t;
    exp   : ver_t;
  end;

  wb_t : record
    inst     : inst_t;
    modified : boolean;
    host     : boolean;
    ver      : ver_t;
  end;

  tok_t : record
    pkt    : pkt_t;
    gap    : boolean;
    commit : boolean;
  end;

  com_t : record
    inst : inst_t;
    ver  : ver_t;
    seq  : 0..7;
    host : boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  -- extractor and reference
  x_pkt      : pkt_t;           -- packets started
  x_msgs     : idx_t;           -- messages of the open packet
  x_open     : boolean;
  x_gap      : boolean;
  x_host     : boolean;         -- host operation already issued
  x_tokens   : tok_n_t;
  g_epoch    : ep_t;
  g_com      : array [inst_t] of ver_t;
  g_spec     : array [inst_t] of ver_t;
  g_touched  : array [inst_t] of boolean;

  -- channels
  symq       : array [0..QD-1] of req_t;
  symq_n     : 0..QD;
  rspq       : array [0..QD-1] of rsp_t;
  rspq_n     : 0..QD;
  fldq       : array [0..QD] of tok_t;   -- tokens the feature unit still has to pass
  fldq_tok   : array [0..QD] of boolean; -- entry is a token, else a message
  fldq_n     : 0..QD+1;
  wbq        : array [0..QD-1] of wb_t;
  wbq_n      : 0..QD;
  tokq       : array [0..0] of tok_t;
  tokq_n     : 0..1;

  -- feature unit
  f_last     : ver_t;           -- own latest version, for same_as_prev

  -- context manager
  c_cur_pkt  : pkt_t;
  c_tokens   : tok_n_t;
  c_open     : boolean;         -- current packet's token not yet processed
  c_clear    : boolean;         -- host clear waiting for its write-back
  c_epoch    : ep_t;
  c_spec     : array [inst_t] of ver_t;
  c_has_spec : array [inst_t] of boolean;
  c_spec_mod : array [inst_t] of boolean;
  c_pend     : array [inst_t] of 0..NWB; -- write-backs in flight
  c_wbfifo   : array [0..NWB-1] of inst_t;
  c_wbfifo_n : 0..NWB;
  c_prev_ok  : boolean;
  c_prev     : inst_t;
  c_com      : array [0..NCOM-1] of com_t;
  c_com_n    : 0..NCOM;
  c_ram      : array [inst_t] of ver_t;
  c_seq      : 0..7;
  c_last_seq : array [inst_t] of 0..7;
  c_written  : array [inst_t] of boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function upd(base : ver_t; idx : idx_t) : ver_t;
var r : ver_t;
begin
  r := base;
  r.valid := true;
  if base.valid then
    r.v := (base.v * 3 + 1 + idx) % NVAL;
  else
    r.v := (1 + idx) % NVAL;
  endif;
  return r;
end;

function stale_of(ver : ver_t; eff : ep_t) : boolean;
begin
  return ver.ep != eff;
end;

-- Effect of one message on a version, as the specification states it
function apply(kind : kind_t; base : ver_t; eff : ep_t; idx : idx_t) : ver_t;
var r : ver_t;
begin
  r := base;
  if kind = K_UPDATE then
    if !stale_of(base, eff) then
      r := upd(base, idx);
    endif;
  elsif kind = K_SNAPSHOT then
    r.valid := false;
    r.v := 0;
    r.ep := eff;
    r := upd(r, idx);
  elsif kind = K_CLEAR then
    r.valid := false;
    r.v := 0;
    r.ep := eff;
  endif;
  return r;
end;

function nspec() : 0..NI;
var n : 0..NI;
begin
  n := 0;
  for i : inst_t do
    if c_has_spec[i] then n := n + 1; endif;
  endfor;
  return n;
end;

function same_ver(a : ver_t; b : ver_t) : boolean;
begin
  return a.valid = b.valid & a.ep = b.ep & (!a.valid | a.v = b.v);
end;

procedure push_sym(r : req_t);
begin
  symq[symq_n] := r;
  symq_n := symq_n + 1;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  x_pkt := 0;
  x_msgs := 0;
  x_open := false;
  x_gap := false;
  x_host := false;
  x_tokens := 0;
  c_tokens := 0;
  g_epoch := 0;
  for i : inst_t do
    g_com[i].valid := false;
    g_com[i].v := 0;
    g_com[i].ep := 0;
    undefine g_spec[i];
    g_touched[i] := false;
    c_ram[i] := g_com[i];
    undefine c_spec[i];
    c_has_spec[i] := false;
    c_spec_mod[i] := false;
    c_pend[i] := 0;
    c_last_seq[i] := 0;
    c_written[i] := false;
  endfor;
  undefine symq;
  symq_n := 0;
  undefine rspq;
  rspq_n := 0;
  undefine fldq;
  undefine fldq_tok;
  fldq_n := 0;
  undefine wbq;
  wbq_n := 0;
  undefine tokq;
  tokq_n := 0;
  undefine f_last;
  c_cur_pkt := 0;
  c_open := false;
  c_clear := false;
  c_epoch := 0;
  undefine c_wbfifo;
  c_wbfifo_n := 0;
  c_prev_ok := false;
  undefine c_prev;
  undefine c_com;
  c_com_n := 0;
  c_seq := 0;
end;

-- =============================================================================
-- Extractor and framer, with the reference
-- =============================================================================

ruleset gap : boolean do
  rule "packet start"
    !x_open & x_pkt < NPKT
  ==>
  begin
    x_open := true;
    x_pkt := x_pkt + 1;
    x_msgs := 0;
    x_gap := gap;
    for i : inst_t do
      g_touched[i] := false;
      undefine g_spec[i];
    endfor;
  end;
end;

ruleset s : sym_t; snap : boolean do
  rule "message"
    x_open & x_msgs < MAXMSG & symq_n < QD & fldq_n <= QD
  ==>
  var r : req_t; base : ver_t; eff : ep_t;
  begin
    r.sym := s;
    r.idx := x_msgs;
    r.pkt := x_pkt;
    r.gap := x_gap;
    r.kind := (snap ? K_SNAPSHOT : K_UPDATE);
    r.tok := x_tokens;
    eff := (x_gap ? (g_epoch + 1) % NEP : g_epoch);
    if s < NI then
      base := (g_touched[s] ? g_spec[s] : g_com[s]);
      r.exp := apply(r.kind, base, eff, x_msgs);
      g_spec[s] := r.exp;
      g_touched[s] := true;
    else
      undefine r.exp;
    endif;
    push_sym(r);
    fldq_tok[fldq_n] := false;
    undefine fldq[fldq_n];
    fldq_n := fldq_n + 1;
    x_msgs := x_msgs + 1;
  end;
end;

ruleset commit : boolean do
  rule "packet end"
    x_open & fldq_n <= QD
  ==>
  begin
    fldq[fldq_n].pkt := x_pkt;
    fldq[fldq_n].gap := x_gap;
    fldq[fldq_n].commit := commit;
    fldq_tok[fldq_n] := true;
    fldq_n := fldq_n + 1;
    x_tokens := (x_tokens + 1) % 4;
    if commit then
      for i : inst_t do
        if g_touched[i] then
          g_com[i] := g_spec[i];
        endif;
      endfor;
      if x_gap then
        g_epoch := (g_epoch + 1) % NEP;
      endif;
    endif;
    for i : inst_t do
      g_touched[i] := false;
      undefine g_spec[i];
    endfor;
    x_open := false;
    x_gap := false;
    x_msgs := 0;
  end;
end;

-- Host operations enter between packets, one per run
ruleset s : inst_t; is_clear : boolean do
  rule "host operation"
    !x_open & !x_host & symq_n < QD & fldq_n <= QD
  ==>
  var r : req_t;
  begin
    r.sym := s;
    r.idx := 0;
    r.pkt := x_pkt;
    r.gap := false;
    r.kind := (is_clear ? K_CLEAR : K_READ);
    r.tok := x_tokens;
    r.exp := apply(r.kind, g_com[s], g_epoch, 0);
    if is_clear then
      g_com[s] := r.exp;
    endif;
    push_sym(r);
    fldq_tok[fldq_n] := false;
    undefine fldq[fldq_n];
    fldq_n := fldq_n + 1;
    x_host := true;
  end;
end;

-- =============================================================================
-- Context manager
-- =============================================================================

rule "lookup and respond"
  symq_n > 0 & rspq_n < QD
==>
var r : req_t; o : rsp_t; new_pkt : boolean; host : boolean; i : inst_t; go : boolean;
begin
  r := symq[0];
  host := (r.kind = K_CLEAR | r.kind = K_READ);
  new_pkt := host | !c_open | r.pkt != c_cur_pkt;
  go := true;

  -- barrier: an earlier token or host clear not yet processed
  if r.tok != c_tokens | c_clear then
    go := false;
  endif;

  if go & r.sym < NI then
    i := r.sym;
    -- write-back tracker full
    if r.kind != K_READ & c_wbfifo_n = NWB then
      go := false;
    endif;
    -- a new version takes an SCB entry, speculative and committed entries share them
    if !c_has_spec[i] & r.kind != K_READ & c_com_n + nspec() >= NCOM then
      go := false;
    endif;
    -- wait for the instrument's write-back in flight unless the feature unit forwards
    if c_pend[i] > 0 & !(c_prev_ok & c_prev = i & !new_pkt) then
      go := false;
    endif;
  endif;

  if go then
    o.kind := r.kind;
    o.idx := r.idx;
    o.exp := r.exp;
    o.eff := (host ? c_epoch : (r.gap ? (c_epoch + 1) % NEP : c_epoch));
    if r.sym >= NI then
      o.skip := true;
      undefine o.inst;
      o.same := false;
      o.stale := false;
      undefine o.ver;
    else
      i := r.sym;
      o.skip := false;
      o.inst := i;
      o.same := !new_pkt & c_prev_ok & c_prev = i;
      -- youngest version: own speculative, committed not yet written, RAM
      if c_has_spec[i] then
        o.ver := c_spec[i];
      else
        o.ver := c_ram[i];
        for k : 0..NCOM-1 do
          if k < c_com_n then
            if c_com[k].inst = i then
              o.ver := c_com[k].ver;
            endif;
          endif;
        endfor;
      endif;
      o.stale := stale_of(o.ver, o.eff);
      if r.kind = K_READ then
        if !same_ver(o.ver, r.exp) then
          error "host read returned a version other than the committed one";
        endif;
      else
        if c_has_spec[i] & host then
          error "host operation met a speculative version";
        endif;
        if !c_has_spec[i] then
          c_spec_mod[i] := false;
          c_spec[i] := o.ver;
        endif;
        c_has_spec[i] := true;
        c_pend[i] := c_pend[i] + 1;
        c_wbfifo[c_wbfifo_n] := i;
        c_wbfifo_n := c_wbfifo_n + 1;
        if r.kind = K_CLEAR then
          c_clear := true;
        endif;
      endif;
    endif;

    if host then
      c_open := false;
      c_prev_ok := false;
      undefine c_prev;
    else
      if new_pkt then
        c_cur_pkt := r.pkt;
        c_open := true;
        c_prev_ok := false;
        undefine c_prev;
      endif;
      if !o.skip then
        c_prev_ok := true;
        c_prev := o.inst;
      endif;
    endif;

    rspq[rspq_n] := o;
    rspq_n := rspq_n + 1;
    for k : 0..QD-2 do
      if k + 1 < symq_n then symq[k] := symq[k + 1]; else undefine symq[k]; endif;
    endfor;
    undefine symq[QD - 1];
    symq_n := symq_n - 1;
  endif;
end;

rule "write-back"
  wbq_n > 0
==>
var w : wb_t; i : inst_t;
begin
  w := wbq[0];
  if c_wbfifo_n = 0 then
    error "write-back with no response outstanding";
  endif;
  if c_wbfifo[0] != w.inst then
    error "write-back for another instrument than the oldest response";
  endif;
  i := w.inst;
  if !c_has_spec[i] then
    error "write-back for an instrument without a speculative version";
  endif;
  c_spec[i] := w.ver;
  c_spec_mod[i] := c_spec_mod[i] | w.modified;
  c_pend[i] := c_pend[i] - 1;
  for k : 0..NWB-2 do
    if k + 1 < c_wbfifo_n then c_wbfifo[k] := c_wbfifo[k + 1]; else undefine c_wbfifo[k]; endif;
  endfor;
  undefine c_wbfifo[NWB - 1];
  for k : 0..QD-2 do
    if k + 1 < wbq_n then wbq[k] := wbq[k + 1]; else undefine wbq[k]; endif;
  endfor;
  undefine wbq[QD - 1];
  c_wbfifo_n := c_wbfifo_n - 1;
  wbq_n := wbq_n - 1;

  -- a host clear commits at once
  if w.host then
    if c_com_n >= NCOM then
      error "committed versions overflow";
    endif;
    c_seq := (c_seq + 1) % 8;
    c_com[c_com_n].inst := i;
    c_com[c_com_n].ver := w.ver;
    c_com[c_com_n].seq := c_seq;
    c_com[c_com_n].host := true;
    c_com_n := c_com_n + 1;
    c_has_spec[i] := false;
    c_spec_mod[i] := false;
    undefine c_spec[i];
    c_clear := false;
  endif;
end;

rule "token"
  tokq_n > 0
==>
var t : tok_t; n : 0..NI;
begin
  t := tokq[0];
  if c_wbfifo_n != 0 then
    error "token with a write-back outstanding";
  endif;
  if c_clear then
    error "token during a host clear";
  endif;
  n := 0;
  for i : inst_t do
    if c_has_spec[i] & c_spec_mod[i] & t.commit then
      n := n + 1;
    endif;
  endfor;
  if c_com_n + n > NCOM then
    error "commit found no room";
  else
    for i : inst_t do
      if c_has_spec[i] & c_spec_mod[i] & t.commit then
        c_seq := (c_seq + 1) % 8;
        c_com[c_com_n].inst := i;
        c_com[c_com_n].ver := c_spec[i];
        c_com[c_com_n].seq := c_seq;
        c_com[c_com_n].host := false;
        c_com_n := c_com_n + 1;
      endif;
      c_has_spec[i] := false;
      c_spec_mod[i] := false;
      undefine c_spec[i];
    endfor;
    if t.commit & t.gap then
      c_epoch := (c_epoch + 1) % NEP;
    endif;
    c_open := false;
    c_prev_ok := false;
    undefine c_prev;
    c_tokens := (c_tokens + 1) % 4;
    undefine tokq[0];
    tokq_n := 0;
  endif;
end;

rule "drain"
  c_com_n > 0
==>
var e : com_t;
begin
  e := c_com[0];
  if c_written[e.inst] & e.seq = c_last_seq[e.inst] then
    error "instrument written twice for one commit";
  endif;
  c_ram[e.inst] := e.ver;
  c_last_seq[e.inst] := e.seq;
  c_written[e.inst] := true;
  for k : 0..NCOM-2 do
    if k + 1 < c_com_n then c_com[k] := c_com[k + 1]; else undefine c_com[k]; endif;
  endfor;
  undefine c_com[NCOM - 1];
  c_com_n := c_com_n - 1;
end;

-- =============================================================================
-- Feature unit
-- =============================================================================

rule "feature unit takes a response"
  rspq_n > 0 & wbq_n < QD & fldq_n > 0
==>
var o : rsp_t; base : ver_t; w : wb_t; nv : ver_t;
begin
  o := rspq[0];
  if fldq_tok[0] then
    -- the token at the head passes first
    return;
  endif;
  if !o.skip & o.kind != K_READ then
    base := (o.same ? f_last : o.ver);
    nv := apply(o.kind, base, o.eff, o.idx);
    if !same_ver(nv, o.exp) then
      error "feature unit computed from a wrong version";
    endif;
    w.inst := o.inst;
    w.ver := nv;
    w.host := (o.kind = K_CLEAR);
    w.modified := (o.kind != K_UPDATE) | !(o.same ? stale_of(f_last, o.eff) : o.stale);
    f_last := nv;
    wbq[wbq_n] := w;
    wbq_n := wbq_n + 1;
  endif;
  for k : 0..QD-2 do
    if k + 1 < rspq_n then rspq[k] := rspq[k + 1]; else undefine rspq[k]; endif;
  endfor;
  undefine rspq[QD - 1];
  rspq_n := rspq_n - 1;
  for k : 0..QD-1 do
    if k + 1 < fldq_n then
      if fldq_tok[k + 1] then fldq[k] := fldq[k + 1]; else undefine fldq[k]; endif;
      fldq_tok[k] := fldq_tok[k + 1];
    else
      undefine fldq[k];
      undefine fldq_tok[k];
    endif;
  endfor;
  undefine fldq[QD];
  undefine fldq_tok[QD];
  fldq_n := fldq_n - 1;
end;

-- The token leaves only after the packet's last write-back was taken
rule "feature unit passes a token"
  fldq_n > 0 & tokq_n = 0 & wbq_n = 0
==>
begin
  if fldq_tok[0] then
    tokq[0] := fldq[0];
    tokq_n := 1;
    for k : 0..QD-1 do
      if k + 1 < fldq_n then
        if fldq_tok[k + 1] then fldq[k] := fldq[k + 1]; else undefine fldq[k]; endif;
        fldq_tok[k] := fldq_tok[k + 1];
      else
        undefine fldq[k];
        undefine fldq_tok[k];
      endif;
    endfor;
    undefine fldq[QD];
    undefine fldq_tok[QD];
    fldq_n := fldq_n - 1;
    undefine f_last;
  endif;
end;

-- Quiescent end of a run
rule "idle"
  x_pkt = NPKT & !x_open & x_host & symq_n = 0 & rspq_n = 0 & fldq_n = 0 & wbq_n = 0
  & tokq_n = 0 & c_com_n = 0
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "at most one speculative version per instrument"
  forall i : inst_t do
    c_pend[i] > 0 -> c_has_spec[i]
  endforall;

invariant "committed state equals the good packets in order"
  (x_pkt = NPKT & !x_open & symq_n = 0 & rspq_n = 0 & fldq_n = 0 & wbq_n = 0
   & tokq_n = 0 & c_com_n = 0)
  ->
  forall i : inst_t do same_ver(c_ram[i], g_com[i]) endforall;

invariant "partition epoch matches the reference at rest"
  (fldq_n = 0 & tokq_n = 0 & !x_open) -> c_epoch = g_epoch;

invariant "writes of one instrument in commit order"
  forall k : 0..NCOM-1 do
    forall m : 0..NCOM-1 do
      (k < m & m < c_com_n & c_com[k].inst = c_com[m].inst)
      -> c_com[k].seq != c_com[m].seq
    endforall
  endforall;
