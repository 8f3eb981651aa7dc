// Selection of the front-end, .M wrap and flag tests

function automatic fdsp_test create_vfe_test(string name, int unsigned seed);
  fdsp_test test;
  case (name)
    "flag_timing": begin
      flag_timing_test created = new(name, seed);
      test = created;
    end
    "m_wrap": begin
      m_wrap_test created = new(name, seed);
      test = created;
    end
    default: test = null;
  endcase
  return test;
endfunction
