// Selection of the front-end, .M wrap and flag tests

function automatic fdsp_test create_fe_flag_test(string name, int unsigned seed);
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
    "fe_targets": begin
      fe_targets_test created = new(name, seed);
      test = created;
    end
    "fe_full_loops": begin
      fe_full_loops_test created = new(name, seed);
      test = created;
    end
    "fe_zero_layout": begin
      fe_zero_layout_test created = new(name, seed);
      test = created;
    end
    "fe_zero_region": begin
      fe_zero_region_test created = new(name, seed);
      test = created;
    end
    "fe_irq_refill": begin
      fe_irq_refill_test created = new(name, seed);
      test = created;
    end
    "fe_irq_return_five": begin
      fe_irq_return_five_test created = new(name, seed);
      test = created;
    end
    "fe_stall_switch": begin
      fe_stall_switch_test created = new(name, seed);
      test = created;
    end
    "fe_reset_edge": begin
      fe_reset_edge_test created = new(name, seed);
      test = created;
    end
    default: test = null;
  endcase
  return test;
endfunction
