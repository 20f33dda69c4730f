// ============================================================================
// tb_dispatch.svh : selection of the test named by +TEST
// ============================================================================

// Every test runs from an initial block of its own, so that no one process
// holds the code of all the tests
bit test_go = 0;
bit test_done = 0;
bit test_claimed = 0;

`define SND_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_claimed = 1; \
      CALL; \
      test_done = 1; \
    end \
  end

task automatic run_test(string name);
  if (name.substr(0, 5) == "model_") monitor_acc = 0;
  wait_reset_done();
  begin
    int delay;
    if ($value$plusargs("WB_DELAY=%d", delay) && delay != 64) set_wb_delay(delay);
  end
  retain_from_args();
  x8_from_args();
  admit_meas_from_args();
  test_go = 1;
  @(cycle_done);
  if (!test_claimed) begin
    fail($sformatf("unknown test %s", name));
    return;
  end
  wait (test_done);
endtask

`SND_TEST("smoke_read",          t_smoke_read())
`SND_TEST("smoke_pwrite_read",   t_smoke_pwrite_read())
`SND_TEST("smoke_fwrite_read",   t_smoke_fwrite_read())
`SND_TEST("smoke_amo",           t_smoke_amo())
`SND_TEST("smoke_apb",           t_smoke_apb())
`SND_TEST("rand_axi",            t_rand_axi())
`SND_TEST("rand_amo_hot",        t_rand_amo_hot())
`SND_TEST("rand_mixed",          t_rand_mixed())
`SND_TEST("rand_mixed_strict",   t_rand_mixed_strict())
`SND_TEST("mode_switch",         t_mode_switch())
`SND_TEST("backpressure",        t_backpressure())
`SND_TEST("rand_knobs",          t_rand_knobs())
`SND_TEST("long_bursts",         t_long_bursts())
`SND_TEST("err_correctable",     t_err_correctable())
`SND_TEST("err_ue_poison",       t_err_mixed(0))
`SND_TEST("err_ue_error",        t_err_mixed(1))
`SND_TEST("err_marked",          t_err_marked())
`SND_TEST("err_ue_toggle",       t_err_ue_toggle())
`SND_TEST("wr_credit_hold",      t_wr_credit_hold())
`SND_TEST("few_credits",         t_few_credits())
`SND_TEST("reset_mid",           t_reset_mid())
`SND_TEST("pwrite_corrected",    t_pwrite_corrected())
`SND_TEST("pwrite_poisoned",     t_pwrite_poisoned(0))
`SND_TEST("pwrite_poisoned_err", t_pwrite_poisoned(1))
`SND_TEST("cas_fail_clean",      t_cas_fail_clean())
`SND_TEST("fadd_special",        t_fadd_special())
`SND_TEST("wb_inflight",         t_wb_inflight())
`SND_TEST("fwrite_cancel",       t_fwrite_cancel())
`SND_TEST("release_race",        t_release_race())
`SND_TEST("strict_dirty",        t_strict_dirty())
`SND_TEST("strict_corrected",    t_strict_corrected())
`SND_TEST("poison_cover",        t_poison_cover())
`SND_TEST("store_full",          t_store_full())
`SND_TEST("tag_full",            t_tag_full(0))
`SND_TEST("rsp_blocked",         t_tag_full(1))
`SND_TEST("meas_hit_latency",    t_meas_hit_latency())
`SND_TEST("meas_fold",           t_meas_fold())
`SND_TEST("meas_fadd_chain",     t_meas_fadd_chain())
`SND_TEST("meas_decoder",        t_meas_decoder())
`SND_TEST("meas_rmw_pwrite",     t_meas_rmw(0, 0))
`SND_TEST("meas_rmw_amo",        t_meas_rmw(1, 0))
`SND_TEST("meas_rmw_reads",      t_meas_rmw(0, 1))
`SND_TEST("meas_modes",          t_meas_modes())
`SND_TEST("meas_axi_ports",      t_meas_axi_ports())
`SND_TEST("fadd_last_ready",     t_fadd_last_ready())
`SND_TEST("rmw_byte_writes",     t_rmw_rate(0, 64))
`SND_TEST("rmw_narrow_writes",   t_rmw_rate(1, 64))
`SND_TEST("rmw_writes_amo",      t_rmw_rate(2, 64))
`SND_TEST("rmw_fadd",            t_rmw_rate(3, 64))
`SND_TEST("mixed_read_rmw",      t_mixed_read_rmw())
`SND_TEST("hit_while_hot",       t_hit_while_hot())
`SND_TEST("fold_busy",           t_fold_busy())
`SND_TEST("poison_uniform",      t_poison_uniform())
`SND_TEST("poison_stuck_marked", t_poison_stuck_marked())
`SND_TEST("fill_poison_marked",  t_fill_poison_marked())
`SND_TEST("demand_scrub_lone",   t_demand_scrub_lone())
`SND_TEST("mark_mid_traffic",    t_mark_mid_traffic())
`SND_TEST("mark_plus_one",       t_mark_plus_one())
`SND_TEST("err_every_device",    t_err_every_device())
`SND_TEST("regs_map",            t_regs_map())
`SND_TEST("regs_reset",          t_regs_reset())
`SND_TEST("model_ecc",           t_model_ecc())
`SND_TEST("model_fp",            t_model_fp())
`SND_TEST("patrol_range",        t_patrol_range())
`SND_TEST("patrol_mid_traffic",  t_patrol_mid_traffic())
`SND_TEST("scrub_collide",       t_scrub_collide())
`SND_TEST("log_irq",             t_log_irq())
`SND_TEST("log_fifo",            t_log_fifo())
`SND_TEST("log_clear_race",      t_log_clear_race())
`SND_TEST("log_saturate",        t_log_saturate())
`SND_TEST("wp_hit_long",         t_wp_hit(WP_LONG))
`SND_TEST("wp_hit_no_credit",    t_wp_hit(WP_NO_CREDIT))
`SND_TEST("wp_hit_done_held",    t_wp_hit(WP_DONE_HELD))
`SND_TEST("wp_second_wb",        t_wp_second_wb(WP_LONG))
`SND_TEST("wp_second_wb_held",   t_wp_second_wb(WP_NO_CREDIT))
`SND_TEST("wp_table_full",       t_wp_table_full())
`SND_TEST("wp_reset_first",      t_wp_reset(1))
`SND_TEST("wp_reset_alone",      t_wp_reset(0))
`SND_TEST("patrol_pos_cross",    t_patrol_pos_cross())
`SND_TEST("wb_early_entries",    t_wb_early(0))
`SND_TEST("wb_early_buffers",    t_wb_early(1))
`SND_TEST("wp_id_overlap",       t_wp_id_overlap())
`SND_TEST("wp_strict_queued",    t_wp_strict_queued())
`SND_TEST("wp_drain_full",       t_wp_drain_full())
`SND_TEST("wp_scrub_pending",    t_wp_scrub_pending())
`SND_TEST("wp_full_latency",     t_wp_full_latency())
`SND_TEST("patrol_source_reread", t_patrol_source_reread())
`SND_TEST("hit_entries_full",    t_hit_entries_full())
`SND_TEST("ready_fair",          t_ready_fair())
`SND_TEST("proto_r1",            t_proto_r1())
`SND_TEST("proto_r2",            t_proto_r2())
`SND_TEST("proto_r3",            t_proto_r3())
`SND_TEST("proto_r4",            t_proto_r4())
`SND_TEST("proto_r5",            t_proto_r5())
`SND_TEST("proto_dr2",           t_proto_dr2())
`SND_TEST("proto_dr3",           t_proto_dr3())
`SND_TEST("proto_forward",       t_proto_forward())
`SND_TEST("proto_r6",            t_proto_r6())
`SND_TEST("retain_rc1",          t_retain_rc1())
`SND_TEST("retain_rc2",          t_retain_rc2())
`SND_TEST("retain_rc4",          t_retain_rc4())
`SND_TEST("retain_rc5",          t_retain_rc5())
`SND_TEST("retain_hit_again",    t_retain_hit_again())
`SND_TEST("retain_write_through", t_retain_write_through())
`SND_TEST("retain_replace",      t_retain_replace())
`SND_TEST("retain_return_wait",  t_retain_return_wait())
`SND_TEST("retain_patrol",       t_retain_patrol())
`SND_TEST("retain_repair",       t_retain_repair())
`SND_TEST("rand_retain_repair",  t_rand_retain_repair())
`SND_TEST("retain_reset",        t_retain_reset())
`SND_TEST("retain_enable_toggle", t_retain_enable_toggle())
`SND_TEST("meas_retain_hit",     t_meas_retain_hit())
`SND_TEST("meas_retain_rate",    t_meas_retain_rate())
`SND_TEST("cycle_stamps",        t_cycle_stamps())
`SND_TEST("model_vec",           t_model_vec())
`SND_TEST("vec_smoke",           t_vec_smoke())
`SND_TEST("vec_decerr",          t_vec_decerr())
`SND_TEST("vec_poison",          t_vec_poison(0))
`SND_TEST("vec_poison_err",      t_vec_poison(1))
`SND_TEST("vec_fwrite_cancel",   t_vec_fwrite_cancel())
`SND_TEST("vec_scalar_mix",      t_vec_scalar_mix(0))
`SND_TEST("vec_scalar_mix_strict", t_vec_scalar_mix(1))
`SND_TEST("vec_hot_retain",      t_vec_hot_retain())
`SND_TEST("vec_patrol",          t_vec_patrol())
`SND_TEST("vec_reset",           t_vec_reset())
`SND_TEST("vec_backpressure",    t_vec_backpressure())
`SND_TEST("vec_nan_zero",        t_vec_nan_zero())
`SND_TEST("vec_stall",           t_vec_stall(0, 64))
`SND_TEST("vec_stall_strict",    t_vec_stall(1, 64))
`SND_TEST("vec_stall_limit",     t_vec_stall(0, 100))
`SND_TEST("vec_stall_limit_strict", t_vec_stall(1, 100))
`SND_TEST("vec_rand_shared",     t_vec_rand_shared(0))
`SND_TEST("vec_rand_shared_strict", t_vec_rand_shared(1))
`SND_TEST("meas_vec_hit",        t_meas_vec_hit())
`SND_TEST("meas_vec_fold",       t_meas_vec_fold())
`SND_TEST("meas_vec_contexts",   t_meas_vec_contexts())
`SND_TEST("meas_vec_rmw",        t_meas_vec_rmw())
`SND_TEST("meas_vec_pwrite_beside", t_meas_vec_pwrite_beside())
`SND_TEST("x8_poison_fault",     t_x8_poison_fault())
`SND_TEST("x8_mode_marked",      t_x8_mode_marked())
`SND_TEST("x8_retain_marked",    t_x8_retain_marked())
`SND_TEST("x8_two_nibble",       t_x8_two_nibble())
`SND_TEST("x8_mode_offsets",     t_x8_mode_offsets())
`SND_TEST("x8_poison_cross",     t_x8_poison_cross())
`SND_TEST("x8_log_devices",      t_x8_log_devices())
`SND_TEST("x8_reset_first",      t_x8_reset_first())
`SND_TEST("meas_decoder_x8",     t_x8_meas_decoder())
`SND_TEST("vec_limit",           t_vec_limit(0))
`SND_TEST("vec_limit_strict",    t_vec_limit(1))
`SND_TEST("vl1_store_full",      t_vl1(0, 0))
`SND_TEST("vl1_store_full_strict", t_vl1(1, 0))
`SND_TEST("vl1_vec_limit",       t_vl1(0, 1))
`SND_TEST("vl1_vec_limit_strict", t_vl1(1, 1))
`SND_TEST("admit_al1",            t_admit_al1())
`SND_TEST("admit_al2",            t_admit_al2())
`SND_TEST("admit_al3",            t_admit_al3())
`SND_TEST("admit_al4",            t_admit_al4())
`SND_TEST("admit_al5",            t_admit_al5())
`SND_TEST("admit_limit_writes",   t_admit_limit_writes())
`SND_TEST("admit_class_writes",   t_admit_class_writes())
`SND_TEST("admit_enable_toggle",  t_admit_enable_toggle())
`SND_TEST("admit_follow_writes",  t_admit_follow_writes())
`SND_TEST("admit_fenced",         t_admit_fenced())
`SND_TEST("admit_decerr_limit",   t_admit_decerr_limit())
`SND_TEST("admit_lines",          t_admit_lines())
`SND_TEST("admit_rsp_backpressure", t_admit_rsp_backpressure())
`SND_TEST("admit_reset_waiting",  t_admit_reset_waiting())
`SND_TEST("reread_wb",            t_reread())

`include "tb_tests_admit_meas.svh"
`SND_TEST("admit_victims_fadd",  t_admit_victims(AGGR_FADD, 1, 64))
`SND_TEST("admit_victims_fadd_off", t_admit_victims(AGGR_FADD, 0, 64))
`SND_TEST("admit_victims_vector", t_admit_victims(AGGR_VECTOR, 1, 64))
`SND_TEST("admit_victims_misses", t_admit_victims(AGGR_MISSES, 1, 64))
`SND_TEST("admit_victims_yield", t_admit_victims(AGGR_FOUR_LINES, 1, 1))
`SND_TEST("admit_victims_yield_reset", t_admit_victims(AGGR_FOUR_LINES, 1, 64))
`SND_TEST("admit_rand",          t_admit_rand())
`SND_TEST("ready_two_aggr",      t_ready_two_aggr())
`SND_TEST("ready_class_fair",    t_ready_class_fair())
`SND_TEST("ready_axi_mix",       t_ready_axi_mix())
`SND_TEST("ready_rand",          t_ready_rand())

`include "tb_tests_yield.svh"
`SND_TEST("yield_burst_8",       t_yield_burst(8, 40))
`SND_TEST("yield_burst_16",      t_yield_burst(16, 30))

`undef SND_TEST
