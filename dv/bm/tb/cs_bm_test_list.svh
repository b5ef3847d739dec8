// Tests by name
function automatic cs_bm_test cs_bm_test_create(string name);
  cs_bm_test_smoke smoke;
  case (name)
    "smoke": begin
      smoke = new();
      return smoke;
    end
    default: return null;
  endcase
endfunction
