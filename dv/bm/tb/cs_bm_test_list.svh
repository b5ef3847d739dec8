// Tests by name
`define CS_BM_TEST(NAME) \
    `"NAME`": begin \
      cs_bm_test_``NAME t = new(); \
      return t; \
    end

function automatic cs_bm_test cs_bm_test_create(string name);
  case (name)
    `CS_BM_TEST(smoke)
    `CS_BM_TEST(throughput)
    `CS_BM_TEST(one_port)
    `CS_BM_TEST(latency)
    `CS_BM_TEST(credit_rate)
    `CS_BM_TEST(lossless)
    `CS_BM_TEST(review_b1)
    `CS_BM_TEST(review_b2)
    `CS_BM_TEST(review_b3)
    `CS_BM_TEST(review_b4)
    `CS_BM_TEST(review_b5)
    `CS_BM_TEST(review_b6)
    `CS_BM_TEST(review_b7)
    `CS_BM_TEST(headroom_without_xoff)
    `CS_BM_TEST(pfc_refresh)
    `CS_BM_TEST(err_lossy)
    `CS_BM_TEST(err_headroom)
    `CS_BM_TEST(err_credit)
    `CS_BM_TEST(err_malformed)
    `CS_BM_TEST(err_index)
    `CS_BM_TEST(err_log_full)
    `CS_BM_TEST(err_disabled)
    `CS_BM_TEST(err_pfc_disabled)
    `CS_BM_TEST(reset_traffic)
    `CS_BM_TEST(soft_reset_traffic)
    `CS_BM_TEST(config_edges)
    `CS_BM_TEST(random_mix)
    `CS_BM_TEST(err_sbe)
    `CS_BM_TEST(review_b8)
    `CS_BM_TEST(err_dbe_packet)
    `CS_BM_TEST(err_dbe_free)
    `CS_BM_TEST(deadlock_watchdog)
    "deadlock_partition": begin
      cs_bm_test_deadlock t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

`undef CS_BM_TEST
