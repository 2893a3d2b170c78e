// Configuration, registers and timebase

module kpc_cfg
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg,
    parameter type axi_req_t = axi_lite_req_t,
    parameter type axi_rsp_t = axi_lite_rsp_t,
    parameter type cnt_req_t = kpc_pkg::cnt_req_t,
    parameter type cnt_rsp_t = kpc_pkg::cnt_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Register port
    input  axi_req_t                          axi_req_i,
    output axi_rsp_t                          axi_rsp_o,
    // Timebase
    output tick_t                             tick_o,
    output recip_t                            period_recip_o,
    // Register values
    output glob_regs_t                        glob_o,
    output time_t                             release_stagger_o,
    output dom_regs_t    [Cfg.NumDomains-1:0] dom_o,
    output vcode_t       [Cfg.NumDomains-1:0] dom_boot_vcode_o,
    output part_regs_t   [  Cfg.NumParts-1:0] part_o,
    output sensor_regs_t [Cfg.NumSensors-1:0] sensor_o,
    output part_idx_t    [  Cfg.NumCores-1:0] core_map_o,
    output weight_t      [ Cfg.NumEvents-1:0] weight_o,
    output leak_table_t                       leak_o,
    output vf_table_t                         vf_min_o,
    output baseline_t    [Cfg.NumDomains-1:0] baseline_o,
    // Exchange registers (active copies) and exchange state
    output d2d_regs_t                         d2d_regs_o,
    input  d2d_status_t                       d2d_status_i,
    // Telemetry access
    output irq_vec_t                          irq_clear_o,
    output cnt_req_t                          cnt_req_o,
    input  cnt_rsp_t                          cnt_rsp_i,
    input  energy_t      [  Cfg.NumParts-1:0] energy_i,
    input  irq_vec_t                          irq_status_i,
    // Sequencer status
    input  dom_state_t   [Cfg.NumDomains-1:0] dom_state_i,
    input  logic                              dvfs_active_i,
    input  logic         [Cfg.NumDomains-1:0] timeout_i,
    // Allocator status
    input  logic                              alloc_busy_i,
    input  pwr_t         [  Cfg.NumParts-1:0] part_budget_i,
    input  pwr_core_t    [  Cfg.NumCores-1:0] core_budget_i,
    input  logic                              socket_oversub_i,
    input  logic         [Cfg.NumDomains-1:0] dom_oversub_i,
    // PI status
    input  logic                              pi_busy_i,
    input  ratio_t       [  Cfg.NumParts-1:0] part_ratio_i,
    input  ratio_t       [Cfg.NumDomains-1:0] dom_ratio_i,
    input  disp_t        [  Cfg.NumCores-1:0] guard_cap_i,
    // Estimation status
    input  pwr_t         [  Cfg.NumParts-1:0] part_avg_i,
    input  pwr_core_t    [  Cfg.NumCores-1:0] core_est_i,
    input  pwr_t                              socket_pwr_i,
    input  logic         [  Cfg.NumCores-1:0] overrun_i,
    // Current limit status
    input  logic         [Cfg.NumDomains-1:0] peak_thr_i,
    input  logic         [Cfg.NumDomains-1:0] sust_active_i,
    input  pwr_t         [Cfg.NumDomains-1:0] dom_cap_i,
    input  cur_t         [Cfg.NumDomains-1:0] dom_cur_i,
    input  pwr_t         [Cfg.NumDomains-1:0] dom_pwr_i,
    // Thermal status
    input  logic         [Cfg.NumSensors-1:0] warn_i,
    input  logic         [Cfg.NumSensors-1:0] trip_i,
    input  logic         [Cfg.NumSensors-1:0] fault_i,
    input  logic                              prochot_i,
    // Droop status
    input  logic         [Cfg.NumDomains-1:0] dom_stretch_i
);

  // Front end
  logic       wr_valid;
  map_addr_t  wr_addr;
  map_data_t  wr_data;
  map_strb_t  wr_strb;
  requester_t wr_user;
  logic       wr_done;
  logic       wr_err;
  logic       wr_commit;
  logic       rd_valid;
  map_addr_t  rd_addr;
  requester_t rd_user;
  logic       rd_done;
  logic       rd_err;
  map_data_t  rd_data;

  kpc_cfg_axi #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axi_req_i (axi_req_i),
      .axi_rsp_o (axi_rsp_o),
      .wr_valid_o(wr_valid),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .wr_user_o (wr_user),
      .wr_done_i (wr_done),
      .wr_err_i  (wr_err),
      .rd_valid_o(rd_valid),
      .rd_addr_o (rd_addr),
      .rd_user_o (rd_user),
      .rd_done_i (rd_done),
      .rd_err_i  (rd_err),
      .rd_data_i (rd_data)
  );

  // Decode and firewall of both requests
  part_count_t act_parts;
  map_decode_t wr_dec;
  map_decode_t rd_dec;
  logic        wr_allowed;
  logic        rd_allowed;

  kpc_cfg_decode #(
      .Cfg(Cfg)
  ) u_wr_decode (
      .addr_i   (wr_addr),
      .user_i   (wr_user),
      .write_i  (1'b1),
      .parts_i  (act_parts),
      .dec_o    (wr_dec),
      .allowed_o(wr_allowed)
  );

  kpc_cfg_decode #(
      .Cfg(Cfg)
  ) u_rd_decode (
      .addr_i   (rd_addr),
      .user_i   (rd_user),
      .write_i  (1'b0),
      .parts_i  (act_parts),
      .dec_o    (rd_dec),
      .allowed_o(rd_allowed)
  );

  // Register banks and timebase
  logic                          vf_ok;
  tick_t                         tick;
  recip_t                        recip;
  logic                          tb_pending;
  glob_regs_t                    glob_pend;
  part_regs_t [Cfg.NumParts-1:0] part_pend;
  part_idx_t  [Cfg.NumCores-1:0] core_map_pend;
  d2d_regs_t                     d2d_pend;

  kpc_cfg_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid),
      .wr_dec_i         (wr_dec),
      .wr_allowed_i     (wr_allowed),
      .wr_data_i        (wr_data),
      .wr_strb_i        (wr_strb),
      .wr_done_o        (wr_done),
      .wr_err_o         (wr_err),
      .wr_commit_o      (wr_commit),
      .vf_ok_i          (vf_ok),
      .dvfs_active_i    (dvfs_active_i),
      .tick_o           (tick),
      .recip_o          (recip),
      .tb_pending_o     (tb_pending),
      .glob_pend_o      (glob_pend),
      .part_pend_o      (part_pend),
      .core_map_pend_o  (core_map_pend),
      .d2d_pend_o       (d2d_pend),
      .glob_o           (glob_o),
      .release_stagger_o(release_stagger_o),
      .dom_o            (dom_o),
      .boot_vcode_o     (dom_boot_vcode_o),
      .part_o           (part_o),
      .core_map_o       (core_map_o),
      .d2d_o            (d2d_regs_o),
      .act_parts_o      (act_parts),
      .irq_clear_o      (irq_clear_o)
  );

  // Sensor thresholds and tables
  map_data_t rd_sensor_word;
  map_data_t rd_weight_word;
  map_data_t rd_vf_word;
  map_data_t rd_leak_word;
  map_data_t rd_base_word;

  kpc_cfg_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_sensor_i(wr_commit && wr_dec.block == BlkSensor),
      .wr_weight_i(wr_commit && wr_dec.block == BlkWeight),
      .wr_vf_i    (wr_commit && wr_dec.block == BlkVf),
      .wr_leak_i  (wr_commit && wr_dec.block == BlkLeak),
      .wr_base_i  (wr_commit && wr_dec.block == BlkBase),
      .wr_unit_i  (wr_dec.unit),
      .wr_index_i (wr_dec.index),
      .wr_data_i  (wr_data),
      .wr_strb_i  (wr_strb),
      .rd_unit_i  (rd_dec.unit),
      .rd_index_i (rd_dec.index),
      .rd_sensor_o(rd_sensor_word),
      .rd_weight_o(rd_weight_word),
      .rd_vf_o    (rd_vf_word),
      .rd_leak_o  (rd_leak_word),
      .rd_base_o  (rd_base_word),
      .sensor_o   (sensor_o),
      .weight_o   (weight_o),
      .leak_o     (leak_o),
      .vf_min_o   (vf_min_o),
      .baseline_o (baseline_o),
      .vf_ok_o    (vf_ok)
  );

  // Read path
  kpc_cfg_read #(
      .Cfg      (Cfg),
      .cnt_req_t(cnt_req_t),
      .cnt_rsp_t(cnt_rsp_t)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (rd_valid),
      .rd_dec_i         (rd_dec),
      .rd_allowed_i     (rd_allowed),
      .rd_done_o        (rd_done),
      .rd_err_o         (rd_err),
      .rd_data_o        (rd_data),
      .glob_i           (glob_pend),
      .release_stagger_i(release_stagger_o),
      .dom_i            (dom_o),
      .dom_boot_vcode_i (dom_boot_vcode_o),
      .part_i           (part_pend),
      .core_map_i       (core_map_pend),
      .recip_i          (recip),
      .tb_pending_i     (tb_pending),
      .vf_ok_i          (vf_ok),
      .d2d_i            (d2d_pend),
      .d2d_status_i     (d2d_status_i),
      .rd_sensor_i      (rd_sensor_word),
      .rd_weight_i      (rd_weight_word),
      .rd_vf_i          (rd_vf_word),
      .rd_leak_i        (rd_leak_word),
      .rd_base_i        (rd_base_word),
      .cnt_req_o        (cnt_req_o),
      .cnt_rsp_i        (cnt_rsp_i),
      .energy_i         (energy_i),
      .irq_status_i     (irq_status_i),
      .dom_state_i      (dom_state_i),
      .dvfs_active_i    (dvfs_active_i),
      .timeout_i        (timeout_i),
      .alloc_busy_i     (alloc_busy_i),
      .part_budget_i    (part_budget_i),
      .core_budget_i    (core_budget_i),
      .socket_oversub_i (socket_oversub_i),
      .dom_oversub_i    (dom_oversub_i),
      .pi_busy_i        (pi_busy_i),
      .part_ratio_i     (part_ratio_i),
      .dom_ratio_i      (dom_ratio_i),
      .guard_cap_i      (guard_cap_i),
      .part_avg_i       (part_avg_i),
      .core_est_i       (core_est_i),
      .socket_pwr_i     (socket_pwr_i),
      .overrun_i        (overrun_i),
      .peak_thr_i       (peak_thr_i),
      .sust_active_i    (sust_active_i),
      .dom_cap_i        (dom_cap_i),
      .dom_cur_i        (dom_cur_i),
      .dom_pwr_i        (dom_pwr_i),
      .warn_i           (warn_i),
      .trip_i           (trip_i),
      .fault_i          (fault_i),
      .prochot_i        (prochot_i),
      .dom_stretch_i    (dom_stretch_i)
  );

  assign tick_o         = tick;
  assign period_recip_o = recip;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.NumCores <= MaxCores && Cfg.NumDomains <= MaxDomains &&
            Cfg.NumParts <= MaxParts && Cfg.NumSensors <= MaxCores)
    else $error("kpc_cfg: sizes above the register map");
    assert (Cfg.NumEvents <= NumEventsFixed)
    else $error("kpc_cfg: more events than weight registers");
  end

  a_period_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick.period |-> !alloc_busy_i && !pi_busy_i);
  a_partition_write_scope :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_commit && wr_user != RequesterMgmt |->
      wr_dec.block == BlkPage && 32'(wr_dec.unit) == 32'(wr_user) &&
      wr_dec.word inside {PwDemand, PwWeight});
  a_partition_no_exchange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_done && !rd_err && rd_user != RequesterMgmt |->
      !(rd_dec.block == BlkGlob && rd_dec.word >= GwD2dRole));
  a_refused_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done && wr_user > RequesterMgmt |->
      wr_err);
  a_one_table_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_commit |-> wr_dec.hit);
`endif

endmodule
