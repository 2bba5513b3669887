// Test names known to the testbench

function automatic jsh_test jsh_make_test(string name);
  jsh_test_front_end front_end;
  case (name)
    "one_channel": begin
      jsh_test_one_channel test = new();
      return test;
    end
    "all_channels": begin
      jsh_test_all_channels test = new();
      return test;
    end
    "shared_slot": begin
      jsh_test_shared_slot test = new();
      return test;
    end
    "update_on_epoch": begin
      jsh_test_update_on_epoch test = new();
      return test;
    end
    "closed_loop": begin
      jsh_test_closed_loop test = new();
      return test;
    end
    "random": begin
      jsh_test_random test = new();
      return test;
    end
    "constrained": begin
      jsh_test_constrained test = new();
      return test;
    end
    "rate_8": front_end = new(name, 8.0e6, 2, 0, 4);
    "rate_16368": front_end = new(name, 16.368e6, 2, 0, 4);
    "rate_40": front_end = new(name, 40.0e6, 2, 0, 4);
    "format_w1_sm": front_end = new(name, 20.0e6, 1, 0, 2);
    "format_w1_twos": front_end = new(name, 20.0e6, 1, 1, 2);
    "format_w1_offset": front_end = new(name, 20.0e6, 1, 2, 2);
    "format_w4_sm": front_end = new(name, 20.0e6, 4, 0, 2);
    "format_w4_twos": front_end = new(name, 20.0e6, 4, 1, 2);
    "format_w4_offset": front_end = new(name, 20.0e6, 4, 2, 2);
    "err_admission": begin
      jsh_test_err_admission test = new();
      return test;
    end
    "err_cmd_results": begin
      jsh_test_err_cmd_results test = new();
      return test;
    end
    "err_update_late": begin
      jsh_test_err_update_late test = new();
      return test;
    end
    "err_bias_commit": begin
      jsh_test_err_bias_commit test = new();
      return test;
    end
    "err_ring_full": begin
      jsh_test_err_ring_full test = new();
      return test;
    end
    "err_restart": begin
      jsh_test_err_restart test = new();
      return test;
    end
    "err_stop_tic": begin
      jsh_test_err_stop_tic test = new();
      return test;
    end
    "err_fifo_overrun": begin
      jsh_test_err_fifo_overrun test = new();
      return test;
    end
    "err_reset_adc": begin
      jsh_test_err_reset_adc test = new();
      return test;
    end
    "err_reset_core": begin
      jsh_test_err_reset_core test = new();
      return test;
    end
    "err_reset_core_inflight": begin
      jsh_test_err_reset_core test = new(name, 1);
      return test;
    end
    "err_stop_tie": begin
      jsh_test_err_stop_tie test = new();
      return test;
    end
    "err_reset_pulse": begin
      jsh_test_err_reset_pulse test = new();
      return test;
    end
    "err_random_init": begin
      jsh_test_err_random_init test = new();
      return test;
    end
    "err_adc_late_clock": begin
      jsh_test_err_adc_late_clock test = new();
      return test;
    end
    "err_record_stall": begin
      jsh_test_err_record_path test = new(name, 0);
      return test;
    end
    "err_record_slverr": begin
      jsh_test_err_record_path test = new(name, 1);
      return test;
    end
    "reg_back_to_back": begin
      jsh_test_reg_back_to_back test = new();
      return test;
    end
    "err_overrun_long": begin
      jsh_test_err_overrun_long test = new();
      return test;
    end
    "meander_window": begin
      jsh_test_meander_window test = new();
      return test;
    end
    "meander_switch": begin
      jsh_test_meander_switch test = new();
      return test;
    end
    "meander_sync_min": begin
      jsh_test_meander_switch test = new(name, 32'h0000_0001, 32'h0000_000A, 1);
      return test;
    end
    default: begin
      jsh_test test = jsh_make_cal_test(name);
      if (test == null) test = jsh_make_acq_test(name);
      if (test == null) test = jsh_make_notch_test(name);
      if (test == null) test = jsh_make_blanker_test(name);
      if (test == null) test = jsh_make_cover_test(name);
      if (test == null) test = jsh_make_blank_figure_test(name);
      if (test == null) test = jsh_make_tic_test(name);
      return test;
    end
  endcase
  return front_end;
endfunction
