// Top-level tests, one line per test class
// KPC_TEST(name) includes name.svh and maps +TEST=name to class name.
// KPC_TEST_FILE(name) includes name.svh only.
// KPC_INCLUDED_TEST(name) maps a class defined in a file listed above.
`KPC_TEST(kpc_smoke_test)
`KPC_TEST(kpc_reg_test)
`KPC_TEST(kpc_reset_test)
`KPC_INCLUDED_TEST(kpc_reset_dvfs_test)
`KPC_INCLUDED_TEST(kpc_reset_late_ack_test)
`KPC_TEST_FILE(kpc_droop_test)
`KPC_INCLUDED_TEST(kpc_droop_step_test)
`KPC_INCLUDED_TEST(kpc_droop_action_test)
`KPC_INCLUDED_TEST(kpc_droop_prop_test)
`KPC_INCLUDED_TEST(kpc_droop_hold_test)
`KPC_INCLUDED_TEST(kpc_droop_wake_test)
`KPC_INCLUDED_TEST(kpc_droop_vtrans_test)
`KPC_INCLUDED_TEST(kpc_droop_ftrans_test)
`KPC_INCLUDED_TEST(kpc_droop_reset_regs_test)
`KPC_TEST(kpc_droop_ring)
`KPC_TEST_FILE(slow_common)
`KPC_TEST(slow_dvfs_storm)
`KPC_TEST(slow_floor_silent_vr)
`KPC_TEST(slow_reset_raise)
`KPC_TEST(slow_vf_reenable)
`KPC_TEST(slow_vf_late_b)
`KPC_TEST(slow_peak_current)
`KPC_TEST(slow_sock_late_step)
`KPC_TEST(slow_thermal_trip)
`KPC_TEST(slow_stuck_sensor)
`KPC_TEST(slow_telem)
`ifdef KPC_PWR_PROBE
`KPC_TEST(pwr_alloc_random)
`KPC_TEST(pwr_alloc_guarantee_sum)
`KPC_TEST(pwr_alloc_return)
`KPC_TEST(pwr_alloc_domain_cap)
`KPC_TEST(pwr_alloc_remap)
`KPC_TEST(pwr_alloc_latency)
`KPC_TEST(pwr_alloc_mode_change)
`KPC_TEST(pwr_alloc_weight_zero)
`KPC_TEST(pwr_loop_settle)
`KPC_TEST(pwr_loop_settle_up)
`KPC_TEST(pwr_loop_publish)
`KPC_TEST(pwr_loop_peak_hold)
`KPC_TEST(pwr_seq_targets)
`KPC_TEST(pwr_pi_scipy)
`KPC_TEST(pwr_est_trace)
`KPC_TEST(pwr_est_latency)
`KPC_TEST(slow_sustained)
`endif
// Review cases
`KPC_TEST(slow_stuck_step)
`KPC_TEST(slow_hang_leak_fault)
`KPC_TEST(kpc_idle_wake)
`ifdef KPC_PWR_PROBE
`KPC_TEST(pwr_guard_release)
`KPC_TEST(pwr_guard_room)
`KPC_TEST(slow_sust_tenant)
`KPC_TEST(pwr_idle_leak)
`KPC_INCLUDED_TEST(pwr_idle_leak_unused)
`endif
// Coverage
`KPC_TEST(cov_irq_causes)
`KPC_TEST(cov_therm_raise)
`ifdef KPC_PWR_PROBE
`KPC_TEST(cov_alloc_policy)
`endif
// Independent checks of the droop path, thermal protection and current limits
`ifdef KPC_PWR_PROBE
`KPC_TEST(ind_lim_peak)
`KPC_TEST(ind_therm_screen)
`KPC_TEST(ind_droop_ramp)
`KPC_TEST(ind_lim_unknown_v)
`KPC_TEST(slow_sock_false)
`KPC_TEST(ind_lim_bucket_short)
`KPC_TEST(ind_lim_vcode0)
`endif
// Current limits at the boot voltage and across voltage changes
`ifdef KPC_PWR_PROBE
`KPC_TEST(slow_sust_vfall)
`KPC_TEST(slow_rail_boot)
`KPC_TEST(slow_rail_vlower)
`endif
`KPC_TEST(ind_droop_edge)
// Independent checks of estimation, PI loops, sequencing and the first allocation
`ifdef KPC_PWR_PROBE
`KPC_TEST(ind_alloc_first_period)
`KPC_TEST(ind_est_exact)
`KPC_TEST(ind_pi_guard)
`KPC_TEST(ind_seq_rules)
`endif
// Independent checks of the droop counters, resets and zero-limit idle windows
`ifdef KPC_PWR_PROBE
`KPC_TEST(ind_droop_count)
`KPC_TEST(ind_reset_droop)
`KPC_TEST(ind_reset_strobe)
`KPC_TEST(ind_idle_zero)
`KPC_TEST(ind_droop_stagger)
`endif
// Independent checks of the budget guard floor, capping off and the allocation-to-PI hand-over
`ifdef KPC_PWR_PROBE
`KPC_TEST(ind_guard_zero)
`KPC_TEST(ind_cap_off)
`KPC_TEST(ind_alloc_pi_busy)
`endif
// Droop prediction targets
`KPC_TEST_FILE(pred_target_step)
`KPC_INCLUDED_TEST(pred_target_step_20)
`KPC_INCLUDED_TEST(pred_target_step_40)
`KPC_INCLUDED_TEST(pred_target_step_droop_20)
`KPC_INCLUDED_TEST(pred_target_step_droop_40)
`KPC_TEST(pred_target_release)
`KPC_TEST(pred_target_capped)
`KPC_TEST(pred_target_beside)
// Independent checks of droop prediction
`ifdef KPC_PWR_PROBE
`KPC_TEST(ind_pred_latency)
`KPC_TEST(ind_pred_enable)
`KPC_TEST(ind_pred_writes)
`KPC_TEST(ind_pred_thr)
`KPC_TEST(ind_pred_shift)
`KPC_TEST(ind_pred_reset)
`KPC_TEST(ind_pred_foreign)
`KPC_TEST(ind_pred_count)
`KPC_TEST(ind_pred_ratio)
`KPC_TEST(ind_pred_caps)
`endif
// Independent checks of same-cycle handshake peers and timebase writes against the strobe
`KPC_TEST(ind_seq_fast_peer)
`ifdef KPC_PWR_PROBE
`KPC_TEST(ind_tb_double_write)
`endif
