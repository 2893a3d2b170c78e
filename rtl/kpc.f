rtl/kpc_pkg.sv
rtl/kpc_sync.sv
rtl/kpc_rst_sync.sv
rtl/kpc_ram_sp.sv
rtl/kpc_div.sv
rtl/kpc_cfg_axi.sv
rtl/kpc_cfg_timebase.sv
rtl/kpc_cfg_tables.sv
rtl/kpc_cfg_decode.sv
rtl/kpc_cfg_regs.sv
rtl/kpc_cfg_read.sv
rtl/kpc_cfg.sv
rtl/kpc_droop_fe.sv
rtl/kpc_droop_resp.sv
rtl/kpc_droop_pred.sv
rtl/kpc_ramp_lim.sv
rtl/kpc_pwr_est_mac.sv
rtl/kpc_pwr_est_leak.sv
rtl/kpc_pwr_est_sum.sv
rtl/kpc_pwr_est.sv
rtl/kpc_cur_lim_rail.sv
rtl/kpc_cur_lim_sock.sv
rtl/kpc_cur_lim_sust.sv
rtl/kpc_cur_lim.sv
rtl/kpc_therm_prochot.sv
rtl/kpc_therm.sv
rtl/kpc_alloc_search.sv
rtl/kpc_alloc_claim.sv
rtl/kpc_alloc_core.sv
rtl/kpc_alloc_dom.sv
rtl/kpc_alloc.sv
rtl/kpc_pi.sv
rtl/kpc_dvfs_fsm.sv
rtl/kpc_dvfs_seq.sv
rtl/kpc_d2d_split.sv
rtl/kpc_d2d_pri.sv
rtl/kpc_d2d_sec.sv
rtl/kpc_d2d_cut.sv
rtl/kpc_d2d.sv
rtl/kpc_telem.sv
rtl/kpc_top.sv
