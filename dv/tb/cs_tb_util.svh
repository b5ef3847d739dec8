// Error count, verdict and printing helpers

int unsigned tb_errors = 0;
int unsigned tb_max_errors = 20;

function automatic void tb_error(string text);
  tb_errors++;
  $display("ERROR %0t: %s", $time, text);
  if (tb_errors >= tb_max_errors) begin
    $display("stopping after %0d errors", tb_errors);
    $display("TEST FAILED");
    $finish;
  end
endfunction

function automatic logic [159:0] junk_bits();
  return {$urandom, $urandom, $urandom, $urandom, $urandom};
endfunction

function automatic string send_rsp_text(cs_send_rsp_t rsp);
  return $sformatf("status %s ctx %0d flow %0d deadline_ns %0d first_hop_mark %0d",
                   rsp.status.name(), rsp.ctx, rsp.flow, rsp.deadline_ns, rsp.first_hop_mark);
endfunction

function automatic string egr_rsp_text(cs_egress_rsp_t rsp);
  return $sformatf("port %0d mark %0d cap8 %0d ecn_out %0d cap8_out %0d", rsp.port, rsp.mark,
                   rsp.cap8, rsp.ecn_out, rsp.cap8_out);
endfunction

// Parameter set as the registers hold it, word i at offset 4 * i
function automatic void param_to_words(cs_param_t p, output logic [31:0] words[PARAM_WORDS]);
  foreach (words[i]) words[i] = '0;
  words[0] = {13'd0, p.gap_shift, 4'd0, p.m_shift, 4'd0, p.q_shift};
  words[1] = 32'(p.b_target);
  {words[3], words[2]} = 64'(p.w_init);
  {words[5], words[4]} = 64'(p.w_min);
  {words[7], words[6]} = 64'(p.w_max);
  {words[9], words[8]} = 64'(p.a_def);
  {words[11], words[10]} = 64'(p.r_min_def);
  {words[13], words[12]} = 64'(p.r_seed);
  {words[15], words[14]} = 64'(p.r_max);
  {words[17], words[16]} = 64'(p.r_min_ceil);
  {words[19], words[18]} = 64'(p.t_ss);
  {words[21], words[20]} = 64'(p.t_probe);
  words[22] = p.ctrl_interval;
  words[23] = p.idle_cap;
  {words[25], words[24]} = 64'(p.fb_floor);
  words[26] = p.bucket;
  words[27] = p.fold_spacing;
  words[28] = 32'(p.est_pkts);
  {words[30], words[29]} = 64'(p.est_stale);
  words[31] = 32'(p.mtu);
endfunction

// Write to one parameter word, strobes applied, as the staged set takes it
function automatic cs_param_t param_write(cs_param_t p, int unsigned index, logic [31:0] data,
                                          logic [3:0] strb);
  logic [31:0] words[PARAM_WORDS];
  param_to_words(p, words);
  for (int b = 0; b < 4; b++) if (strb[b]) words[index][8*b+:8] = data[8*b+:8];
  p.q_shift = words[0][3:0];
  p.m_shift = words[0][11:8];
  p.gap_shift = words[0][18:16];
  p.b_target = words[1][19:0];
  p.w_init = {words[3][0], words[2]};
  p.w_min = {words[5][0], words[4]};
  p.w_max = {words[7][0], words[6]};
  p.a_def = {words[9][5:0], words[8]};
  p.r_min_def = {words[11][5:0], words[10]};
  p.r_seed = {words[13][5:0], words[12]};
  p.r_max = {words[15][5:0], words[14]};
  p.r_min_ceil = {words[17][5:0], words[16]};
  p.t_ss = {words[19][3:0], words[18]};
  p.t_probe = {words[21][3:0], words[20]};
  p.ctrl_interval = words[22];
  p.idle_cap = words[23];
  p.fb_floor = {words[25][3:0], words[24]};
  p.bucket = words[26];
  p.fold_spacing = words[27];
  p.est_pkts = words[28][7:0];
  p.est_stale = {words[30][3:0], words[29]};
  p.mtu = words[31][15:0];
  return p;
endfunction
