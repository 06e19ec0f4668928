-- =============================================================================
-- sgb_ctx_pipeline.m : context manager pipeline, cycle by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NI      : 2;      -- instruments
  NPKT    : 2;      -- packets in a run
  MAXMSG  : 3;      -- messages per packet
  NSCB    : 4;      -- SCB entries
  NTRK    : 3;      -- responses awaiting their write-back
  SPACING : 4;      -- minimum cycles between messages
  WB_LAT  : 6;      -- response transfer to write-back in the feature unit
  NVAL    : 4;
  NEP     : 2;
  STALL   : 24;     -- cycles without progress that count as a deadlock

type
  inst_t  : 0..NI-1;
  sym_t   : 0..NI;              -- NI has no symbol table entry
  val_t   : 0..NVAL-1;
  ep_t    : 0..NEP-1;
  idx_t   : 0..MAXMSG;
  scb_t   : 0..NSCB-1;
  ptr_t   : 0..2*NSCB-1;        -- ring pointer with wrap bit
  tok_n_t : 0..3;
  kind_t  : enum { K_UPDATE, K_SNAPSHOT, K_CLEAR, K_READ };
  src_t   : enum { S_NONE, S_SPEC, S_COM, S_RAM };
  act_t   : enum { A_IDLE, A_MSG, A_SNAP, A_END_GOOD, A_END_BAD, A_CLEAR, A_READ };

  ver_t : record
    valid : boolean;
    v     : val_t;
    ep    : ep_t;
  end;

  req_t : record
    kind  : kind_t;
    sym   : sym_t;
    idx   : idx_t;
    gap   : boolean;
    tok   : tok_n_t;
    exp   : ver_t;
  end;

  -- lookup in the resolve stages
  look_t : record
    req    : req_t;
    stage  : 0..4;              -- 0 empty, 1 read issued, 2 resolved, 3 SCB data next cycle,
                                -- 4 read again
    src    : src_t;
    entry  : scb_t;             -- entry holding the data
    ctx    : scb_t;             -- entry the write-back goes to
    ram    : ver_t;             -- RAM row read in stage 1
    scb    : ver_t;             -- SCB word read in stage 2
    same   : boolean;
    skip   : boolean;
    push   : boolean;             -- the response expects a write-back
    eff    : ep_t;
  end;

  rsp_t : record
    skip  : boolean;
    inst  : inst_t;
    entry : scb_t;
    same  : boolean;
    stale : boolean;
    eff   : ep_t;
    ver   : ver_t;
    kind  : kind_t;
    idx   : idx_t;
    exp   : ver_t;
  end;

  wb_t : record
    entry    : scb_t;
    modified : boolean;
    ver      : ver_t;
    timer    : 0..WB_LAT;
  end;

  map_t : record
    new_v : boolean;
    new_i : scb_t;
    old_v : boolean;
    old_i : scb_t;
  end;

  meta_t : record
    inst     : inst_t;
    modified : boolean;
    host     : boolean;
    seq      : 0..7;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  -- extractor and reference
  x_pkt      : 0..NPKT;
  x_msgs     : idx_t;
  x_open     : boolean;
  x_gap      : boolean;
  x_host     : boolean;
  x_wait     : 0..SPACING;
  x_tokens   : tok_n_t;
  x_req      : req_t;           -- sym_req offered
  x_req_v    : boolean;
  g_epoch    : ep_t;
  g_com      : array [inst_t] of ver_t;
  g_spec     : array [inst_t] of ver_t;
  g_touched  : array [inst_t] of boolean;

  -- feature unit
  f_items    : array [0..MAXMSG] of boolean;   -- true: token, false: message
  f_tok      : array [0..MAXMSG] of boolean;   -- commit of the token
  f_gap      : array [0..MAXMSG] of boolean;
  f_n        : 0..MAXMSG+1;
  f_pipe     : array [0..1] of wb_t;
  f_pipe_n   : 0..2;
  f_last     : ver_t;
  f_wait     : 0..SPACING;

  -- context manager
  c_look     : look_t;
  c_rsp      : rsp_t;
  c_rsp_v    : boolean;
  c_map      : array [inst_t] of map_t;
  c_meta     : array [scb_t] of meta_t;
  c_scb      : array [scb_t] of ver_t;
  c_head     : ptr_t;
  c_commit   : ptr_t;
  c_tail     : ptr_t;
  c_trk      : array [0..NTRK-1] of scb_t;
  c_trk_n    : 0..NTRK;
  c_tokens   : tok_n_t;
  c_clear    : boolean;
  c_prev_v   : boolean;
  c_prev     : inst_t;
  c_epoch    : ep_t;
  c_ram      : array [inst_t] of ver_t;
  c_drain    : boolean;         -- SCB data of the head entry read, RAM write pending
  c_seq      : 0..7;
  c_last_seq : array [inst_t] of 0..7;
  c_stall    : 0..STALL;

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

function apply(kind : kind_t; base : ver_t; eff : ep_t; idx : idx_t) : ver_t;
var r : ver_t;
begin
  r := base;
  if kind = K_UPDATE then
    if base.ep = eff then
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

function same_ver(a : ver_t; b : ver_t) : boolean;
begin
  return a.valid = b.valid & a.ep = b.ep & (!a.valid | a.v = b.v);
end;

function idx_of(p : ptr_t) : scb_t;
begin
  return p % NSCB;
end;

-- ring distance from the head
function dist(p : ptr_t) : 0..2*NSCB-1;
begin
  return (p + 2*NSCB - c_head) % (2*NSCB);
end;

function is_com(e : scb_t) : boolean;
begin
  return (e + NSCB - idx_of(c_head)) % NSCB < dist(c_commit);
end;

function is_spec(e : scb_t) : boolean;
var d : 0..NSCB-1;
begin
  d := (e + NSCB - idx_of(c_head)) % NSCB;
  return d >= dist(c_commit) & d < dist(c_tail);
end;

function pending(e : scb_t) : 0..NTRK;
var n : 0..NTRK;
begin
  n := 0;
  for k : 0..NTRK-1 do
    if k < c_trk_n then
      if c_trk[k] = e then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function quiet() : boolean;
begin
  return x_pkt = NPKT & !x_open & x_host & !x_req_v & c_look.stage = 0 & !c_rsp_v
       & f_n = 0 & f_pipe_n = 0 & c_head = c_tail & !c_drain;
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
  x_wait := 0;
  x_tokens := 0;
  undefine x_req;
  x_req_v := false;
  g_epoch := 0;
  for i : inst_t do
    g_com[i].valid := false;
    g_com[i].v := 0;
    g_com[i].ep := 0;
    undefine g_spec[i];
    g_touched[i] := false;
    c_ram[i] := g_com[i];
    c_map[i].new_v := false;
    c_map[i].old_v := false;
    undefine c_map[i].new_i;
    undefine c_map[i].old_i;
    c_last_seq[i] := 0;
  endfor;
  undefine f_items;
  undefine f_tok;
  undefine f_gap;
  f_n := 0;
  undefine f_pipe;
  f_pipe_n := 0;
  undefine f_last;
  f_wait := 0;
  undefine c_look;
  c_look.stage := 0;
  undefine c_rsp;
  c_rsp_v := false;
  undefine c_meta;
  undefine c_scb;
  c_head := 0;
  c_commit := 0;
  c_tail := 0;
  undefine c_trk;
  c_trk_n := 0;
  c_tokens := 0;
  c_clear := false;
  c_prev_v := false;
  undefine c_prev;
  c_epoch := 0;
  c_drain := false;
  c_seq := 0;
  c_stall := 0;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

ruleset act : act_t; s : sym_t; gap : boolean do
rule "cycle"
  -- the extractor's choice for this cycle
  -- idle only while a message may not be sent, or between packets while work drains
  (act = A_IDLE & s = 0 & !gap
   & (x_req_v | (x_open & x_wait > 0)
      | (!x_open & (f_n > 0 | f_pipe_n > 0 | c_head != c_tail | c_look.stage != 0 | c_rsp_v))
      | (!x_open & x_pkt = NPKT & x_host)))
  | ((act = A_MSG | act = A_SNAP) & !x_req_v & x_open & x_msgs < MAXMSG & x_wait = 0 & !gap & s < NI
     & f_n <= MAXMSG)
  | ((act = A_END_GOOD | act = A_END_BAD) & !x_req_v & x_open & s = 0 & !gap & f_n <= MAXMSG)
  | ((act = A_CLEAR | act = A_READ) & !x_req_v & !x_open & !x_host & s < NI & !gap & f_n <= MAXMSG)
  | (act = A_IDLE & s = 1 & !x_open & x_pkt < NPKT & !x_req_v)   -- packet start, gap picks the flag
==>
var
  progress : boolean;
  wb_now   : boolean;
  wb       : wb_t;
  w_last   : boolean;
  i        : inst_t;
  o        : rsp_t;
  base     : ver_t;
  r        : req_t;
  e        : scb_t;
  m        : map_t;
  ram_busy : boolean;
  scb_busy : boolean;
  rsp_free : boolean;
  host     : boolean;
  n        : 0..MAXMSG+1;
begin
  progress := false;
  ram_busy := false;
  scb_busy := false;

  -- ===== feature unit: write-back leaves its pipeline =====
  wb_now := false;
  if f_pipe_n > 0 then
    if f_pipe[0].timer = 0 then
      wb := f_pipe[0];
      wb_now := true;
      if f_pipe_n = 2 then f_pipe[0] := f_pipe[1]; else undefine f_pipe[0]; endif;
      undefine f_pipe[1];
      f_pipe_n := f_pipe_n - 1;
    endif;
    for k : 0..1 do
      if k < f_pipe_n then
        if f_pipe[k].timer > 0 then f_pipe[k].timer := f_pipe[k].timer - 1; endif;
      endif;
    endfor;
  endif;

  -- ===== context manager: lookup stage 2 waiting on the write-back =====
  -- decided on the tracker as it stands at the start of the cycle
  w_last := false;
  if c_look.stage = 2 & c_look.src = S_SPEC & !c_look.same then
    if wb_now & wb.entry = c_look.entry & pending(c_look.entry) = 1 then
      w_last := true;
    endif;
  endif;

  -- ===== context manager: write-back =====
  if wb_now then
    progress := true;
    if c_trk_n = 0 then
      error "write-back with no response outstanding";
    endif;
    if c_trk[0] != wb.entry then
      error "write-back out of order";
    endif;
    if !is_spec(wb.entry) then
      error "write-back to an entry that is not speculative";
    endif;
    for k : 0..NTRK-2 do
      if k + 1 < c_trk_n then c_trk[k] := c_trk[k + 1]; else undefine c_trk[k]; endif;
    endfor;
    undefine c_trk[NTRK - 1];
    c_trk_n := c_trk_n - 1;
    c_scb[wb.entry] := wb.ver;
    c_meta[wb.entry].modified := c_meta[wb.entry].modified | wb.modified;
    -- a host clear commits at once
    if c_meta[wb.entry].host then
      c_seq := (c_seq + 1) % 8;
      c_meta[wb.entry].seq := c_seq;
      c_commit := c_tail;
      c_clear := false;
    endif;
  endif;

  -- ===== context manager: token from the feature unit =====
  -- the feature unit passes a token once its pipeline holds no write-back
  if f_n > 0 & f_pipe_n = 0 & !wb_now then
    if f_items[0] then
      progress := true;
      if c_trk_n != 0 then
        error "token with a write-back outstanding";
      endif;
      if c_look.stage != 0 & c_look.req.tok = c_tokens then
        error "token while a lookup of its packet is unresolved";
      endif;
      if f_tok[0] then
        for k : scb_t do
          if is_spec(k) then
            c_seq := (c_seq + 1) % 8;
            c_meta[k].seq := c_seq;
          endif;
        endfor;
        c_commit := c_tail;
        if f_gap[0] then c_epoch := (c_epoch + 1) % NEP; endif;
      else
        for k : scb_t do
          if is_spec(k) then undefine c_meta[k]; undefine c_scb[k]; endif;
        endfor;
        c_tail := c_commit;
      endif;
      c_tokens := (c_tokens + 1) % 4;
      c_prev_v := false;
      undefine c_prev;
      undefine f_last;
      for k : 0..MAXMSG-1 do
        if k + 1 < f_n then
          f_items[k] := f_items[k + 1];
          if f_items[k + 1] then f_tok[k] := f_tok[k + 1]; f_gap[k] := f_gap[k + 1];
          else undefine f_tok[k]; undefine f_gap[k]; endif;
        else
          undefine f_items[k]; undefine f_tok[k]; undefine f_gap[k];
        endif;
      endfor;
      undefine f_items[MAXMSG];
      undefine f_tok[MAXMSG];
      undefine f_gap[MAXMSG];
      f_n := f_n - 1;
    endif;
  endif;

  -- ===== feature unit: takes the response =====
  rsp_free := !c_rsp_v;
  if f_wait > 0 then f_wait := f_wait - 1; endif;
  if c_rsp_v & f_n > 0 & f_wait = 0 then
    if !f_items[0] then
      progress := true;
      o := c_rsp;
      if !o.skip & o.kind != K_READ then
        base := (o.same ? f_last : o.ver);
        wb.ver := apply(o.kind, base, o.eff, o.idx);
        if !same_ver(wb.ver, o.exp) then
          error "feature unit computed from a wrong version";
        endif;
        if o.kind = K_UPDATE then
          wb.modified := base.ep = o.eff;
          if (o.same ? base.ep != o.eff : o.stale) != !wb.modified then
            error "stale flag disagrees with the version";
          endif;
        else
          wb.modified := true;
        endif;
        wb.entry := o.entry;
        wb.timer := WB_LAT - 1;
        f_last := wb.ver;
        if f_pipe_n = 2 then error "feature unit pipeline overflow"; endif;
        f_pipe[f_pipe_n] := wb;
        f_pipe_n := f_pipe_n + 1;
      endif;
      if o.kind = K_READ & !o.skip then
        if !same_ver(o.ver, o.exp) then
          error "host read returned a version other than the committed one";
        endif;
      endif;
      c_rsp_v := false;
      undefine c_rsp;
      rsp_free := true;
      f_wait := SPACING - 1;
      for k : 0..MAXMSG-1 do
        if k + 1 < f_n then
          f_items[k] := f_items[k + 1];
          if f_items[k + 1] then f_tok[k] := f_tok[k + 1]; f_gap[k] := f_gap[k + 1];
          else undefine f_tok[k]; undefine f_gap[k]; endif;
        else
          undefine f_items[k]; undefine f_tok[k]; undefine f_gap[k];
        endif;
      endfor;
      undefine f_items[MAXMSG];
      undefine f_tok[MAXMSG];
      undefine f_gap[MAXMSG];
      f_n := f_n - 1;
    endif;
  endif;

  -- ===== context manager: lookup stage 3, SCB data to the response =====
  if c_look.stage = 3 then
    progress := true;
    o.skip := false;
    o.inst := c_look.req.sym;
    if c_look.req.kind = K_READ then undefine o.entry; else o.entry := c_look.ctx; endif;
    o.same := false;
    o.ver := c_look.scb;
    o.eff := c_look.eff;
    o.stale := o.ver.ep != o.eff;
    o.kind := c_look.req.kind;
    o.idx := c_look.req.idx;
    o.exp := c_look.req.exp;
    c_rsp := o;
    c_rsp_v := true;
    if c_look.push then
      c_trk[c_trk_n] := c_look.ctx;
      c_trk_n := c_trk_n + 1;
    endif;
    undefine c_look;
    c_look.stage := 0;
  endif;

  -- ===== context manager: lookup stage 2, data source =====
  if c_look.stage = 2 & rsp_free then
    o.kind := c_look.req.kind;
    o.idx := c_look.req.idx;
    o.exp := c_look.req.exp;
    o.eff := c_look.eff;
    o.skip := c_look.skip;
    o.same := c_look.same;
    if c_look.skip then
      undefine o.inst;
      undefine o.entry;
      undefine o.ver;
      o.stale := false;
      c_rsp := o;
      c_rsp_v := true;
      if c_look.push then
        c_trk[c_trk_n] := c_look.ctx;
        c_trk_n := c_trk_n + 1;
      endif;
      undefine c_look;
      c_look.stage := 0;
      progress := true;
    else
      o.inst := c_look.req.sym;
      if c_look.req.kind = K_READ then undefine o.entry; else o.entry := c_look.ctx; endif;
      if c_look.same then
        undefine o.ver;
        o.stale := false;
        c_rsp := o;
        c_rsp_v := true;
        if c_look.push then
          c_trk[c_trk_n] := c_look.ctx;
          c_trk_n := c_trk_n + 1;
        endif;
        undefine c_look;
        c_look.stage := 0;
        progress := true;
      elsif c_look.src = S_RAM then
        o.ver := c_look.ram;
        o.stale := o.ver.ep != o.eff;
        c_rsp := o;
        c_rsp_v := true;
        if c_look.push then
          c_trk[c_trk_n] := c_look.ctx;
          c_trk_n := c_trk_n + 1;
        endif;
        undefine c_look;
        c_look.stage := 0;
        progress := true;
      elsif w_last then
        -- forward the write-back
        o.ver := wb.ver;
        o.stale := o.ver.ep != o.eff;
        c_rsp := o;
        c_rsp_v := true;
        if c_look.push then
          c_trk[c_trk_n] := c_look.ctx;
          c_trk_n := c_trk_n + 1;
        endif;
        undefine c_look;
        c_look.stage := 0;
        progress := true;
      elsif c_look.src = S_COM | pending(c_look.entry) = 0 then
        -- SCB read, the lookup has priority over the drain
        scb_busy := true;
        c_look.scb := c_scb[c_look.entry];
        c_look.stage := 3;
        progress := true;
      endif;
    endif;
  endif;

  -- ===== context manager: lookup stage 1, resolve and allocate =====
  if c_look.stage = 1 then
    r := c_look.req;
    host := r.kind = K_CLEAR | r.kind = K_READ;
    if r.sym = NI then
      c_look.skip := true;
      c_look.stage := 2;
      progress := true;
    else
      i := r.sym;
      m := c_map[i];
      c_look.src := S_RAM;
      if m.new_v then
        if is_spec(m.new_i) then
          if c_meta[m.new_i].inst = i then
            c_look.src := S_SPEC;
            c_look.entry := m.new_i;
          endif;
        elsif is_com(m.new_i) then
          if c_meta[m.new_i].inst = i then
            c_look.src := S_COM;
            c_look.entry := m.new_i;
          endif;
        endif;
      endif;
      if c_look.src = S_RAM & m.old_v then
        if is_com(m.old_i) then
          if c_meta[m.old_i].inst = i then
            c_look.src := S_COM;
            c_look.entry := m.old_i;
          endif;
        endif;
      endif;
      c_look.same := !host & c_prev_v & c_prev = i;
      if c_look.same & c_look.src != S_SPEC then
        error "same instrument as the previous response without a speculative version";
      endif;
      if host & c_look.src = S_SPEC then
        error "host operation met a speculative version";
      endif;
      -- allocation of a speculative entry
      if r.kind != K_READ & c_look.src != S_SPEC then
        if dist(c_tail) < NSCB & c_trk_n < NTRK then
          e := idx_of(c_tail);
          c_meta[e].inst := i;
          c_meta[e].modified := false;
          c_meta[e].host := r.kind = K_CLEAR;
          undefine c_meta[e].seq;
          undefine c_scb[e];
          c_map[i].new_v := true;
          c_map[i].new_i := e;
          c_map[i].old_v := c_look.src = S_COM;
          if c_look.src = S_COM then c_map[i].old_i := c_look.entry; else undefine c_map[i].old_i; endif;
          c_tail := (c_tail + 1) % (2*NSCB);
          c_look.push := true;
          c_look.ctx := e;
          c_look.stage := 2;
          if r.kind = K_CLEAR then c_clear := true; endif;
          progress := true;
        else
          -- no free entry or tracker full: read again, a drain may pass the row meanwhile
          c_look.stage := 4;
        endif;
      else
        if r.kind != K_READ then
          if c_trk_n = NTRK then
            c_look.stage := 4;
          else
            c_look.push := true;
            c_look.ctx := c_look.entry;
            c_look.stage := 2;
            progress := true;
          endif;
        else
          c_look.stage := 2;
          progress := true;
        endif;
      endif;
      if c_look.stage = 2 & !host then
        c_prev_v := true;
        c_prev := i;
      endif;
      if c_look.stage = 2 & host then
        c_prev_v := false;
        undefine c_prev;
      endif;
      if c_look.stage = 4 then
        c_look.src := S_NONE;
        undefine c_look.entry;
        undefine c_look.ctx;
        c_look.same := false;
      endif;
    endif;
  endif;

  -- ===== context manager: read again after a failed allocation =====
  if c_look.stage = 4 then
    c_look.ram := c_ram[c_look.req.sym];
    c_look.stage := 1;
    ram_busy := true;
    progress := true;
  endif;

  -- ===== context manager: accept a request =====
  -- one lookup in the resolve stages; waits for earlier tokens and a host clear
  if c_look.stage = 0 & x_req_v then
    if x_req.tok = c_tokens & !c_clear then
      c_look.req := x_req;
      c_look.stage := 1;
      c_look.src := S_NONE;
      undefine c_look.entry;
      undefine c_look.ctx;
      c_look.skip := false;
      c_look.same := false;
      undefine c_look.scb;
      c_look.push := false;
      host := x_req.kind = K_CLEAR | x_req.kind = K_READ;
      c_look.eff := (host ? c_epoch : (x_req.gap ? (c_epoch + 1) % NEP : c_epoch));
      if x_req.sym < NI then
        c_look.ram := c_ram[x_req.sym];
      else
        undefine c_look.ram;
      endif;
      ram_busy := true;
      x_req_v := false;
      undefine x_req;
      progress := true;
    endif;
  endif;

  -- ===== context manager: drain of committed entries =====
  if c_drain & !ram_busy then
    e := idx_of(c_head);
    i := c_meta[e].inst;
    if c_meta[e].seq = c_last_seq[i] then
      error "instrument written twice for one commit";
    endif;
    c_ram[i] := c_scb[e];
    c_last_seq[i] := c_meta[e].seq;
    c_head := (c_head + 1) % (2*NSCB);
    c_drain := false;
    progress := true;
  elsif !c_drain & c_head != c_commit then
    e := idx_of(c_head);
    if !c_meta[e].modified then
      c_head := (c_head + 1) % (2*NSCB);
      progress := true;
    elsif !scb_busy then
      c_drain := true;
      progress := true;
    endif;
  endif;

  -- ===== extractor =====
  if x_wait > 0 then x_wait := x_wait - 1; endif;
  if act = A_IDLE & s = 1 then
    x_open := true;
    x_pkt := x_pkt + 1;
    x_msgs := 0;
    x_gap := gap;
    for k : inst_t do
      g_touched[k] := false;
      undefine g_spec[k];
    endfor;
  elsif act = A_MSG | act = A_SNAP then
    r.sym := s;
    r.idx := x_msgs;
    r.gap := x_gap;
    r.tok := x_tokens;
    r.kind := (act = A_SNAP ? K_SNAPSHOT : K_UPDATE);
    if s < NI then
      base := (g_touched[s] ? g_spec[s] : g_com[s]);
      r.exp := apply(r.kind, base, (x_gap ? (g_epoch + 1) % NEP : g_epoch), x_msgs);
      g_spec[s] := r.exp;
      g_touched[s] := true;
    else
      undefine r.exp;
    endif;
    x_req := r;
    x_req_v := true;
    f_items[f_n] := false;
    f_n := f_n + 1;
    x_msgs := x_msgs + 1;
    x_wait := SPACING - 1;
  elsif act = A_END_GOOD | act = A_END_BAD then
    f_items[f_n] := true;
    f_tok[f_n] := act = A_END_GOOD;
    f_gap[f_n] := x_gap;
    f_n := f_n + 1;
    x_tokens := (x_tokens + 1) % 4;
    if act = A_END_GOOD then
      for k : inst_t do
        if g_touched[k] then g_com[k] := g_spec[k]; endif;
      endfor;
      if x_gap then g_epoch := (g_epoch + 1) % NEP; endif;
    endif;
    for k : inst_t do
      g_touched[k] := false;
      undefine g_spec[k];
    endfor;
    x_open := false;
    x_gap := false;
    x_msgs := 0;
  elsif act = A_CLEAR | act = A_READ then
    r.sym := s;
    r.idx := 0;
    r.gap := false;
    r.tok := x_tokens;
    r.kind := (act = A_CLEAR ? K_CLEAR : K_READ);
    r.exp := apply(r.kind, g_com[s], g_epoch, 0);
    if act = A_CLEAR then g_com[s] := r.exp; endif;
    x_req := r;
    x_req_v := true;
    f_items[f_n] := false;
    f_n := f_n + 1;
    x_host := true;
  endif;

  -- ===== progress watchdog =====
  if progress | !(x_req_v | c_look.stage != 0 | c_rsp_v | f_n > 0 | f_pipe_n > 0
                  | c_head != c_commit | c_drain) then
    c_stall := 0;
  elsif c_stall = STALL then
    error "no progress: deadlock";
  else
    c_stall := c_stall + 1;
  endif;
end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "at most one speculative version per instrument"
  forall a : scb_t do
    forall b : scb_t do
      (a != b & is_spec(a) & is_spec(b)) -> c_meta[a].inst != c_meta[b].inst
    endforall
  endforall;

invariant "committed state equals the good packets in order"
  quiet() -> forall k : inst_t do same_ver(c_ram[k], g_com[k]) endforall;

invariant "partition epoch matches the reference at rest"
  quiet() -> c_epoch = g_epoch;

invariant "writes of one instrument in commit order"
  forall a : scb_t do
    forall b : scb_t do
      (a != b & is_com(a) & is_com(b) & c_meta[a].inst = c_meta[b].inst
       & (a + NSCB - idx_of(c_head)) % NSCB < (b + NSCB - idx_of(c_head)) % NSCB)
      -> c_meta[a].seq != c_meta[b].seq
    endforall
  endforall;
