// Test selection by name

function automatic alb_test create_test(string name, alb_env env);
  alb_test_example_order example_order;
  alb_test_collar_reject collar_reject;
  alb_test_trailing_zeros trailing_zeros;
  alb_test_split_fields split_fields;
  alb_test_bad_checksum bad_checksum;
  alb_test_random_orders random_orders;
  alb_test_refusal_random refusal_random;
  alb_test_exposure exposure;
  alb_test_session_admin session_admin;
  alb_test_reject_flood reject_flood;
  alb_test_op_burst op_burst;
  alb_test_reset_traffic reset_traffic;
  alb_test_throughput throughput;
  alb_test_line_rate_burst line_rate_burst;
  alb_test_registers registers;
  alb_test_tb_selftest tb_selftest;
  alb_test_notional_values notional_values;
  alb_test_duplicate_in_flight duplicate_in_flight;
  alb_test_malformed malformed;
  alb_test_table_full table_full;
  alb_test_replace_race replace_race;
  alb_test_refseq_translation refseq_translation;
  alb_test_exchange_quanta exchange_quanta;
  alb_test_throughput_xonly throughput_xonly;
  alb_test_throughput_same throughput_same;
  alb_test_throughput_host throughput_host;
  alb_test_pool_exhaustion pool_exhaustion;
  alb_test_limit_tag8 limit_tag8;
  alb_test_flush_line_rate flush_line_rate;
  alb_test_in_phase in_phase;
  alb_test_copy_stream copy_stream;
  alb_test_copy_enable copy_enable;
  alb_test_hash_match_flight hash_match_flight;
  alb_test_order_occupancy order_occupancy;
  alb_test_dup_replay dup_replay;
  alb_test_register_order register_order;
  alb_test_gap_fill gap_fill;
  alb_test_rejected_claim rejected_claim;
  alb_test_report_rules report_rules;
  alb_test_refusal_end refusal_end;
  alb_test_refusal_reuse refusal_reuse;
  alb_test_refusal_load refusal_load;
  alb_test_refusal_abandoned refusal_abandoned;
  alb_test_refusal_order refusal_order;
  alb_test_fill_fallback fill_fallback;
  alb_test_refusal_epoch refusal_epoch;
  alb_test_table_full_race table_full_race;
  alb_test_instr_recip instr_recip;
  alb_test_kill_busy kill_busy;
  alb_test_scale_rules scale_rules;
  alb_test_spec_rules spec_rules;
  alb_test_buy_minus buy_minus;
  alb_test_gap_fill_new_seq gap_fill_new_seq;
  alb_test_dup_report_burst dup_report_burst;
  alb_test_target_start target_start;
  alb_test_sched_stall sched_stall;
  alb_test_sched_runs sched_runs;
  alb_test_sched_cutin sched_cutin;
  alb_test_sched_host sched_host;
  alb_test_host_wait_cap host_wait_cap;
  alb_test_host_write_race host_write_race;
  alb_test_out_seq_race out_seq_race;
  alb_test_insert_end_race insert_end_race;
  alb_test_credit_starve credit_starve;
  alb_test_sched_ahead_quanta sched_ahead_quanta;
  alb_test_sched_started_ahead sched_started_ahead;
  case (name)
    "copy_stream": begin
      copy_stream = new(env);
      return copy_stream;
    end
    "copy_enable": begin
      copy_enable = new(env);
      return copy_enable;
    end
    "in_phase": begin
      in_phase = new(env);
      return in_phase;
    end
    "pool_exhaustion": begin
      pool_exhaustion = new(env);
      return pool_exhaustion;
    end
    "limit_tag8": begin
      limit_tag8 = new(env);
      return limit_tag8;
    end
    "flush_line_rate": begin
      flush_line_rate = new(env);
      return flush_line_rate;
    end
    "hash_match_flight": begin
      hash_match_flight = new(env);
      return hash_match_flight;
    end
    "order_occupancy": begin
      order_occupancy = new(env);
      return order_occupancy;
    end
    "dup_replay": begin
      dup_replay = new(env);
      return dup_replay;
    end
    "register_order": begin
      register_order = new(env);
      return register_order;
    end
    "gap_fill": begin
      gap_fill = new(env);
      return gap_fill;
    end
    "line_rate_burst": begin
      line_rate_burst = new(env);
      return line_rate_burst;
    end
    "throughput_xonly": begin
      throughput_xonly = new(env);
      return throughput_xonly;
    end
    "throughput_same": begin
      throughput_same = new(env);
      return throughput_same;
    end
    "throughput_host": begin
      throughput_host = new(env);
      return throughput_host;
    end
    "example_order": begin
      example_order = new(env);
      return example_order;
    end
    "collar_reject": begin
      collar_reject = new(env);
      return collar_reject;
    end
    "trailing_zeros": begin
      trailing_zeros = new(env);
      return trailing_zeros;
    end
    "split_fields": begin
      split_fields = new(env);
      return split_fields;
    end
    "bad_checksum": begin
      bad_checksum = new(env);
      return bad_checksum;
    end
    "random_orders": begin
      random_orders = new(env);
      return random_orders;
    end
    "refusal_random": begin
      refusal_random = new(env);
      return refusal_random;
    end
    "exposure": begin
      exposure = new(env);
      return exposure;
    end
    "session_admin": begin
      session_admin = new(env);
      return session_admin;
    end
    "reject_flood": begin
      reject_flood = new(env);
      return reject_flood;
    end
    "op_burst": begin
      op_burst = new(env);
      return op_burst;
    end
    "reset_traffic": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "throughput": begin
      throughput = new(env);
      return throughput;
    end
    "registers": begin
      registers = new(env);
      return registers;
    end
    "tb_selftest": begin
      tb_selftest = new(env);
      return tb_selftest;
    end
    "notional_values": begin
      notional_values = new(env);
      return notional_values;
    end
    "duplicate_in_flight": begin
      duplicate_in_flight = new(env);
      return duplicate_in_flight;
    end
    "malformed": begin
      malformed = new(env);
      return malformed;
    end
    "table_full": begin
      table_full = new(env);
      return table_full;
    end
    "replace_race": begin
      replace_race = new(env);
      return replace_race;
    end
    "report_rules": begin
      report_rules = new(env);
      return report_rules;
    end
    "rejected_claim": begin
      rejected_claim = new(env);
      return rejected_claim;
    end
    "refseq_translation": begin
      refseq_translation = new(env);
      return refseq_translation;
    end
    "refusal_end": begin
      refusal_end = new(env);
      return refusal_end;
    end
    "refusal_reuse": begin
      refusal_reuse = new(env);
      return refusal_reuse;
    end
    "refusal_abandoned": begin
      refusal_abandoned = new(env);
      return refusal_abandoned;
    end
    "refusal_order": begin
      refusal_order = new(env);
      return refusal_order;
    end
    "fill_fallback": begin
      fill_fallback = new(env);
      return fill_fallback;
    end
    "refusal_epoch": begin
      refusal_epoch = new(env);
      return refusal_epoch;
    end
    "table_full_race": begin
      table_full_race = new(env);
      return table_full_race;
    end
    "instr_recip": begin
      instr_recip = new(env);
      return instr_recip;
    end
    "kill_busy": begin
      kill_busy = new(env);
      return kill_busy;
    end
    "refusal_load": begin
      refusal_load = new(env);
      return refusal_load;
    end
    "target_start": begin
      target_start = new(env);
      return target_start;
    end
    "exchange_quanta": begin
      exchange_quanta = new(env);
      return exchange_quanta;
    end
    "scale_rules": begin
      scale_rules = new(env);
      return scale_rules;
    end
    "spec_rules": begin
      spec_rules = new(env);
      return spec_rules;
    end
    "buy_minus": begin
      buy_minus = new(env);
      return buy_minus;
    end
    "gap_fill_new_seq": begin
      gap_fill_new_seq = new(env);
      return gap_fill_new_seq;
    end
    "dup_report_burst": begin
      dup_report_burst = new(env);
      return dup_report_burst;
    end
    "sched_stall": begin
      sched_stall = new(env);
      return sched_stall;
    end
    "sched_runs": begin
      sched_runs = new(env);
      return sched_runs;
    end
    "sched_cutin": begin
      sched_cutin = new(env);
      return sched_cutin;
    end
    "sched_host": begin
      sched_host = new(env);
      return sched_host;
    end
    "host_wait_cap": begin
      host_wait_cap = new(env);
      return host_wait_cap;
    end
    "host_write_race": begin
      host_write_race = new(env);
      return host_write_race;
    end
    "out_seq_race": begin
      out_seq_race = new(env);
      return out_seq_race;
    end
    "insert_end_race": begin
      insert_end_race = new(env);
      return insert_end_race;
    end
    "credit_starve": begin
      credit_starve = new(env);
      return credit_starve;
    end
    "sched_ahead_quanta": begin
      sched_ahead_quanta = new(env);
      return sched_ahead_quanta;
    end
    "sched_started_ahead": begin
      sched_started_ahead = new(env);
      return sched_started_ahead;
    end
    default: return null;
  endcase
endfunction
