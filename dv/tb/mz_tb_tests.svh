// Test selection by name

function automatic mz_tb_test mz_tb_make_test(string name, mz_tb_env env);
  mz_tb_tx_pam_all tx_pam_all;
  mz_tb_tx_modulo_boundary tx_modulo_boundary;
  mz_tb_tx_bank_swap tx_bank_swap;
  mz_tb_tx_underrun tx_underrun;
  mz_tb_tx_long_jitter tx_long_jitter;
  mz_tb_tx_training_export tx_training_export;
  mz_tb_reset_mid_traffic reset_mid_traffic;
  mz_tb_apb_regs apb_regs;
  mz_tb_dac_underflow_align dac_underflow_align;
  mz_tb_adc_fifo_errors adc_fifo_errors;
  mz_tb_dac_fifo_full dac_fifo_full;
  mz_tb_conv_flag_edges conv_flag_edges;
  mz_tb_ec_erle ec_erle;
  mz_tb_ec_silent_p_zero ec_silent_p_zero;
  mz_tb_ec_leak_edges ec_leak_edges;
  mz_tb_ec_counters ec_counters;
  mz_tb_ec_window ec_window;
  mz_tb_ec_saturation_irq ec_saturation_irq;
  mz_tb_pll_ref_failover pll_ref_failover;
  mz_tb_seq_silence seq_silence;
  mz_tb_seq_slave_onset seq_slave_onset;
  mz_tb_seq_silence_stop seq_silence_stop;
  mz_tb_seq_erle seq_erle;
  mz_tb_seq_fail seq_fail;
  mz_tb_seq_export_timeout seq_export_timeout;
  mz_tb_seq_manual_segment seq_manual_segment;
  mz_tb_reset_commands reset_commands;
  mz_tb_ref_move_order ref_move_order;
  mz_tb_ref_slave_start ref_slave_start;
  mz_tb_snap_reads snap_reads;
  mz_tb_coef_resets coef_resets;
  mz_tb_fifo_rate_offset fifo_rate_offset;
  mz_tb_los_ref_move los_ref_move;
  mz_tb_seq_regs seq_regs;
  mz_tb_rx_commit_index rx_commit_index;
  mz_tb_tx_data_index tx_data_index;
  mz_tb_rx_decision_echo rx_decision_echo;
  mz_tb_rx_payload_backpressure rx_payload_backpressure;
  mz_tb_rx_path_metrics rx_path_metrics;
  mz_tb_rx_snapshot_loops rx_snapshot_loops;
  mz_tb_rx_ffe_rounding rx_ffe_rounding;
  mz_tb_rx_export_search rx_export_search;
  mz_tb_rx_overrun_timing rx_overrun_timing;
  mz_tb_rx_payload_reset rx_payload_reset;
  mz_tb_mon_growth_hold mon_growth_hold;
  mz_tb_rx_dfe_mu_commit rx_dfe_mu_commit;

  case (name)
    "tx_pam_all": begin
      tx_pam_all = new(env);
      return tx_pam_all;
    end
    "tx_modulo_boundary": begin
      tx_modulo_boundary = new(env);
      return tx_modulo_boundary;
    end
    "tx_bank_swap": begin
      tx_bank_swap = new(env);
      return tx_bank_swap;
    end
    "tx_underrun": begin
      tx_underrun = new(env);
      return tx_underrun;
    end
    "tx_long_jitter": begin
      tx_long_jitter = new(env);
      return tx_long_jitter;
    end
    "tx_training_export": begin
      tx_training_export = new(env);
      return tx_training_export;
    end
    "reset_mid_traffic": begin
      reset_mid_traffic = new(env);
      return reset_mid_traffic;
    end
    "apb_regs": begin
      apb_regs = new(env);
      return apb_regs;
    end
    "dac_underflow_align": begin
      dac_underflow_align = new(env);
      return dac_underflow_align;
    end
    "adc_fifo_errors": begin
      adc_fifo_errors = new(env);
      return adc_fifo_errors;
    end
    "dac_fifo_full": begin
      dac_fifo_full = new(env);
      return dac_fifo_full;
    end
    "conv_flag_edges": begin
      conv_flag_edges = new(env);
      return conv_flag_edges;
    end
    "ec_erle_short": begin
      ec_erle = new(name, env, "short", 'h2000);
      return ec_erle;
    end
    "ec_erle_medium": begin
      ec_erle = new(name, env, "medium", 'h2000);
      return ec_erle;
    end
    "ec_erle_long": begin
      ec_erle = new(name, env, "long", 'h4000);
      return ec_erle;
    end
    "ec_erle_short_clipping": begin
      ec_erle = new(name, env, "short", 'h2000);
      ec_erle.shaper_case = "shaper_kaiser_clipping.mem";
      ec_erle.clipping = 1;
      return ec_erle;
    end
    "ec_silent_p_zero": begin
      ec_silent_p_zero = new(env);
      return ec_silent_p_zero;
    end
    "ec_leak_edges": begin
      ec_leak_edges = new(env);
      return ec_leak_edges;
    end
    "ec_counters": begin
      ec_counters = new(env);
      return ec_counters;
    end
    "ec_window": begin
      ec_window = new(env);
      return ec_window;
    end
    "ec_saturation_irq": begin
      ec_saturation_irq = new(env);
      return ec_saturation_irq;
    end
    "pll_ref_failover": begin
      pll_ref_failover = new(env);
      return pll_ref_failover;
    end
    "seq_silence": begin
      seq_silence = new(env);
      return seq_silence;
    end
    "seq_slave_onset": begin
      seq_slave_onset = new(env);
      return seq_slave_onset;
    end
    "seq_silence_stop": begin
      seq_silence_stop = new(env);
      return seq_silence_stop;
    end
    "seq_erle": begin
      seq_erle = new(env);
      return seq_erle;
    end
    "seq_fail": begin
      seq_fail = new(env);
      return seq_fail;
    end
    "seq_export_timeout": begin
      seq_export_timeout = new(env);
      return seq_export_timeout;
    end
    "seq_manual_segment": begin
      seq_manual_segment = new(env);
      return seq_manual_segment;
    end
    "reset_commands": begin
      reset_commands = new(env);
      return reset_commands;
    end
    "ref_move_order": begin
      ref_move_order = new(env);
      return ref_move_order;
    end
    "ref_slave_start": begin
      ref_slave_start = new(env);
      return ref_slave_start;
    end
    "snap_reads": begin
      snap_reads = new(env);
      return snap_reads;
    end
    "coef_resets": begin
      coef_resets = new(env);
      return coef_resets;
    end
    "fifo_rate_offset": begin
      fifo_rate_offset = new(env);
      return fifo_rate_offset;
    end
    "los_ref_move": begin
      los_ref_move = new(env);
      return los_ref_move;
    end
    "seq_regs": begin
      seq_regs = new(env);
      return seq_regs;
    end
    "tx_data_index": begin
      tx_data_index = new(env);
      return tx_data_index;
    end
    "rx_commit_index": begin
      rx_commit_index = new(env);
      return rx_commit_index;
    end
    "rx_decision_echo": begin
      rx_decision_echo = new(env);
      return rx_decision_echo;
    end
    "rx_payload_backpressure": begin
      rx_payload_backpressure = new(env);
      return rx_payload_backpressure;
    end
    "rx_path_metrics": begin
      rx_path_metrics = new(env);
      return rx_path_metrics;
    end
    "rx_snapshot_loops": begin
      rx_snapshot_loops = new(env);
      return rx_snapshot_loops;
    end
    "rx_ffe_rounding": begin
      rx_ffe_rounding = new(env);
      return rx_ffe_rounding;
    end
    "rx_export_search": begin
      rx_export_search = new(env);
      return rx_export_search;
    end
    "rx_overrun_timing": begin
      rx_overrun_timing = new(env);
      return rx_overrun_timing;
    end
    "rx_payload_reset": begin
      rx_payload_reset = new(env);
      return rx_payload_reset;
    end
    "mon_growth_hold": begin
      mon_growth_hold = new(env);
      return mon_growth_hold;
    end
    "rx_dfe_mu_commit": begin
      rx_dfe_mu_commit = new(env);
      return rx_dfe_mu_commit;
    end
    default: return null;
  endcase
endfunction
