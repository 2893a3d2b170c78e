// Independent-check probe signals

interface kpc_ind_probe_if
  import kpc_pkg::*;
(
    input logic clk
);

  // Estimator
  logic  [  MaxCores-1:0] idle;
  logic  [  MaxCores-1:0] overrun;
  disp_t [  MaxCores-1:0] dispatch;
  pwr_t  [  MaxParts-1:0] part_pwr;
  pwr_t  [MaxDomains-1:0] dom_pwr;

  // Sequencer
  logic  [MaxDomains-1:0] timeout;

endinterface
