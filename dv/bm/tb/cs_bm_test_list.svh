// Tests by name
`define CS_BM_TEST_NEW(NAME) \
  begin \
    cs_bm_test_``NAME t = new(); \
    return t; \
  end

function automatic cs_bm_test cs_bm_test_create(string name);
  case (name)
    "smoke": `CS_BM_TEST_NEW(smoke)
    "throughput": `CS_BM_TEST_NEW(throughput)
    "one_port": `CS_BM_TEST_NEW(one_port)
    "latency": `CS_BM_TEST_NEW(latency)
    "credit_rate": `CS_BM_TEST_NEW(credit_rate)
    "lossless": `CS_BM_TEST_NEW(lossless)
    "review_b1": `CS_BM_TEST_NEW(review_b1)
    "review_b2": `CS_BM_TEST_NEW(review_b2)
    "review_b3": `CS_BM_TEST_NEW(review_b3)
    "review_b4": `CS_BM_TEST_NEW(review_b4)
    "review_b5": `CS_BM_TEST_NEW(review_b5)
    "review_b6": `CS_BM_TEST_NEW(review_b6)
    "review_b7": `CS_BM_TEST_NEW(review_b7)
    "headroom_without_xoff": `CS_BM_TEST_NEW(headroom_without_xoff)
    "pfc_refresh": `CS_BM_TEST_NEW(pfc_refresh)
    "err_lossy": `CS_BM_TEST_NEW(err_lossy)
    "err_headroom": `CS_BM_TEST_NEW(err_headroom)
    "err_credit": `CS_BM_TEST_NEW(err_credit)
    "err_malformed": `CS_BM_TEST_NEW(err_malformed)
    "err_cut_xoff": `CS_BM_TEST_NEW(err_cut_xoff)
    "err_index": `CS_BM_TEST_NEW(err_index)
    "err_log_full": `CS_BM_TEST_NEW(err_log_full)
    "err_disabled": `CS_BM_TEST_NEW(err_disabled)
    "err_pfc_disabled": `CS_BM_TEST_NEW(err_pfc_disabled)
    "stall_headroom": `CS_BM_TEST_NEW(stall_headroom)
    "stall_shared": `CS_BM_TEST_NEW(stall_shared)
    "stall_cell": `CS_BM_TEST_NEW(stall_cell)
    "stall_cell_late": `CS_BM_TEST_NEW(stall_cell_late)
    "stall_lossy": `CS_BM_TEST_NEW(stall_lossy)
    "stall_credit": `CS_BM_TEST_NEW(stall_credit)
    "stall_disabled": `CS_BM_TEST_NEW(stall_disabled)
    "stall_inputs": `CS_BM_TEST_NEW(stall_inputs)
    "reset_traffic": `CS_BM_TEST_NEW(reset_traffic)
    "soft_reset_traffic": `CS_BM_TEST_NEW(soft_reset_traffic)
    "config_edges": `CS_BM_TEST_NEW(config_edges)
    "random_mix": `CS_BM_TEST_NEW(random_mix)
    "random_mix_stall": `CS_BM_TEST_NEW(random_mix_stall)
    "random_mix_sop_faults": `CS_BM_TEST_NEW(random_mix_sop_faults)
    "err_sbe": `CS_BM_TEST_NEW(err_sbe)
    "review_b8": `CS_BM_TEST_NEW(review_b8)
    "err_dbe_packet": `CS_BM_TEST_NEW(err_dbe_packet)
    "err_dbe_free": `CS_BM_TEST_NEW(err_dbe_free)
    "deadlock_watchdog": `CS_BM_TEST_NEW(deadlock_watchdog)
    "deadlock_partition": `CS_BM_TEST_NEW(deadlock)
    default: return null;
  endcase
endfunction

`undef CS_BM_TEST_NEW
