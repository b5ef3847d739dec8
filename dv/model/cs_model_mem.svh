// RAM errors: words marked bad here are repaired by the next read of the row

function void cs_model::corrupt_send(int unsigned ctx, logic [SROW_WORDS-1:0] dbe_words,
                                     logic [SROW_WORDS-1:0] sbe_words = '0);
  send_bad[ctx] |= dbe_words;
  send_sbe[ctx] |= sbe_words & ~dbe_words;
endfunction

function void cs_model::corrupt_flow(int unsigned flow, logic [FROW_WORDS-1:0] dbe_words,
                                     logic [FROW_WORDS-1:0] sbe_words = '0);
  flow_bad[flow] |= dbe_words;
  flow_sbe[flow] |= sbe_words & ~dbe_words;
endfunction

function void cs_model::corrupt_recv(int unsigned ctx, logic [RROW_WORDS-1:0] dbe_words,
                                     logic [RROW_WORDS-1:0] sbe_words = '0);
  recv_bad[ctx] |= dbe_words;
  recv_sbe[ctx] |= sbe_words & ~dbe_words;
endfunction

// Sender row as the merge stage hands it on
function cs_srow_t cs_model::s_read(int unsigned ctx, output cs_s_mem_t mem);
  cs_srow_t row;
  cs_scfg_t good;
  logic [SROW_WORDS-1:0] bad;

  row = srows[ctx];
  bad = send_bad[ctx];
  mem = '0;
  if (send_sbe[ctx] != '0) begin
    mem.send_sbe = 1'b1;
    sbe_count[RAM_SEND]++;
    send_sbe[ctx] = '0;
  end
  if (bad == '0) return row;

  mem.send_dbe = 1'b1;
  dbe_count[RAM_SEND]++;
  send_bad[ctx] = '0;
  good = bad[0] ? row.cfg_copy : row.cfg;
  if (bad[1:0] == 2'b11) begin
    mem.cfg_lost = 1'b1;
    return '0;
  end
  if (bad[SROW_WORDS-1:2] != '0) begin
    mem.send_poison = 1'b1;
    row = '0;
    row.cfg = good;
    row.cfg.epoch.poisons = good.epoch.poisons + 1'b1;
    row.cfg.seeded = 1'b0;
    row.cfg_copy = row.cfg;
    row.sig.ss_done = 1'b1;
    row.r = RATE_W'(active.r_min_def) << RATE_FRAC_W;
    row.r_min = row.r;
    row.r_bkt = row.r;
    return row;
  end
  row.cfg = good;
  row.cfg_copy = good;
  return row;
endfunction

// Sender row as the operation holds it after stage 4: an open aggregate whose
// stamp is half the counter range old, or whose poison count has wrapped,
// takes a fresh stamp. A scrub renews only after a poison.
function cs_srow_t cs_model::s_hold(int unsigned ctx, output cs_s_mem_t mem, input bit scrub = 0);
  cs_srow_t row;
  row = s_read(ctx, mem);
  if (row.cfg.open && ((!scrub && cs_stamp_old(stamp_now, row.cfg.epoch.stamp, cfg.stamp_w))
                       || (mem.send_poison && row.cfg.epoch.poisons == '0))) begin
    stamp_now = cs_stamp_next(stamp_now, cfg.stamp_w);
    row.cfg.epoch = '{stamp: stamp_now, poisons: '0};
    row.cfg_copy.epoch = row.cfg.epoch;
  end
  return row;
endfunction

// The flow row an open visits: a live tag whose stamp reads as old is retired
function void cs_model::visit(int unsigned ctx, cs_epoch_t epoch, inout cs_s_mem_t mem);
  cs_frow_t row;
  int unsigned flow;
  flow = visit_flow;
  visit_flow = (visit_flow + 1) % cfg.num_flow;
  row = f_read(flow, mem);
  if (row.binding.bound && !row.binding.lost
      && cs_stamp_old(epoch.stamp, row.binding.epoch.stamp, cfg.stamp_w))
    row.binding.lost = 1'b1;
  frows[flow] = row;
  raise_slane(mem, ERR_NONE, SRC_SLANE, ctx, flow, '0);
endfunction

// Flow row as the merge stage hands it on
function cs_frow_t cs_model::f_read(int unsigned flow, inout cs_s_mem_t mem);
  cs_frow_t row;
  logic [FROW_WORDS-1:0] bad;

  row = frows[flow];
  bad = flow_bad[flow];
  if (flow_sbe[flow] != '0) begin
    mem.flow_sbe = 1'b1;
    sbe_count[RAM_FLOW]++;
    flow_sbe[flow] = '0;
  end
  if (bad == '0) return row;

  mem.flow_dbe = 1'b1;
  mem.flow_lost = 1'b1;
  dbe_count[RAM_FLOW]++;
  flow_bad[flow] = '0;
  if (bad[0]) begin
    row.binding = '0;
    row.binding.lost = 1'b1;
  end
  if (bad[1]) begin
    row.finish = '0;
    row.binding.lost = 1'b1;
  end
  if (bad[2]) row.last_deadline = '0;
  return row;
endfunction
