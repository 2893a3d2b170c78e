// Independent-check probe bound into the top level

module kpc_ind_probe
  import kpc_pkg::*;
(
    input logic                   clk_i,
    input logic  [  MaxCores-1:0] idle_i,
    input logic  [  MaxCores-1:0] overrun_i,
    input disp_t [  MaxCores-1:0] dispatch_i,
    input pwr_t  [  MaxParts-1:0] part_pwr_i,
    input pwr_t  [MaxDomains-1:0] dom_pwr_i,
    input logic  [MaxDomains-1:0] timeout_i
);

  kpc_ind_probe_if probe (.clk(clk_i));

  assign probe.idle = idle_i;
  assign probe.overrun = overrun_i;
  assign probe.dispatch = dispatch_i;
  assign probe.part_pwr = part_pwr_i;
  assign probe.dom_pwr = dom_pwr_i;
  assign probe.timeout = timeout_i;

  // Hand the probe to the test classes
  initial kpc_ind_pkg::ind_probe = probe;

endmodule

bind kpc_top kpc_ind_probe u_ind_probe (
    .clk_i     (clk_i),
    .idle_i    (u_pwr_est.idle_o),
    .overrun_i (u_pwr_est.overrun_o),
    .dispatch_i(u_pwr_est.dispatch_i),
    .part_pwr_i(u_pwr_est.part_pwr_o),
    .dom_pwr_i (u_pwr_est.dom_pwr_o),
    .timeout_i (u_dvfs_seq.timeout_o)
);
