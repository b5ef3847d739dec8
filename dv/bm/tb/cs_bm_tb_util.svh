// Helpers of the testbench

localparam logic [1:0] RESP_OKAY = 2'b00;

function automatic logic [127:0] junk_bits();
  return {$urandom, $urandom, $urandom, $urandom};
endfunction

function automatic int unsigned cells_for(int unsigned length);
  return (length + CELL_BYTES - 1) / CELL_BYTES;
endfunction

// Packet tag that the cell memory keeps at each address
function automatic longint unsigned cell_tag(int unsigned input_idx, longint unsigned packet,
                                             int unsigned index);
  return (longint'(input_idx) << 56) | ((packet & 64'hFF_FFFF_FFFF) << 16) | longint'(index);
endfunction

function automatic string deq_text(cs_bm_deq_t d);
  return $sformatf("port %0d prio %0d addr %0d sop %0d eop %0d length %0d bad %0d", d.port, d.prio,
                   d.addr, d.sop, d.eop, d.length, d.bad);
endfunction

// Uniform packet length in bytes between the bounds
function automatic int unsigned random_length(int unsigned low, int unsigned high);
  return $urandom_range(high, low);
endfunction
