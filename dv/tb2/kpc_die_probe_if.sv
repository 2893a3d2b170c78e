// Allocator signals of one die

interface kpc_die_probe_if
  import kpc_pkg::*;
(
    input logic clk
);

  logic                        rst_n;
  logic                        period;
  logic                        cap_en;
  pwr_t                        socket_limit;
  pwr_t                        plat_pwr_limit;
  pwr_t                        die_limit;
  logic                        cut;
  logic                        busy;
  logic                        done;
  logic                        cut_done;
  pwr_t                        claim_guar;
  pwr_t                        claim_total;
  pwr_t        [MaxParts-1:0]  part_budget;

endinterface
