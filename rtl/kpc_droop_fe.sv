// Droop detector front end

module kpc_droop_fe
  import kpc_pkg::*;
#(
    parameter kpc_cfg_t Cfg = KpcDefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         en_i,
    input  logic       [Cfg.NumTaps-1:0] code_i,
    input  droop_thr_t                   thr_i,
    output level_t                       level_o
);

  localparam int unsigned NT = Cfg.NumTaps;
  localparam int unsigned NL = NumLevels - 1;
  localparam count_t CountFull = count_t'(NT);
  localparam int unsigned TreeDepth = $clog2(NT);
  localparam int unsigned TreeLeaves = 1 << TreeDepth;

  logic   [     NT-1:0]                 code_q;
  logic   [     NT-1:0]                 fixed;
  count_t [TreeDepth:0][TreeLeaves-1:0] tree;
  count_t                               ones;
  count_t                               count_q;
  logic   [     NL-1:0]                 hyst_q;
  logic   [     NL-1:0]                 active;

  // Sample the code (edge 0)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '1;
    end else begin
      code_q <= code_i;
    end
  end

  // Remove bubbles with a three-tap majority, end taps pass
  always_comb begin
    fixed = code_q;
    for (int unsigned i = 1; i + 1 < NT; i++) begin
      fixed[i] = (code_q[i-1] & code_q[i]) | (code_q[i] & code_q[i+1]) |
          (code_q[i-1] & code_q[i+1]);
    end
  end

  // Count ones in a balanced adder tree (edge 1)
  always_comb begin
    tree = '0;
    for (int unsigned i = 0; i < NT; i++) begin
      tree[0][i] = count_t'(fixed[i]);
    end
    for (int unsigned s = 1; s <= TreeDepth; s++) begin
      for (int unsigned i = 0; i < (TreeLeaves >> s); i++) begin
        tree[s][i] = tree[s-1][2*i] + tree[s-1][2*i+1];
      end
    end
    ones = tree[TreeDepth][0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CountFull;
    end else begin
      count_q <= ones;
    end
  end

  // Compare with the domain thresholds, fewer ones is less margin
  always_comb begin
    for (int unsigned l = 0; l < NL; l++) begin
      active[l] = en_i & ((thr_count_t'(count_q) < thr_i.enter[l]) |
                          (hyst_q[l] & (thr_count_t'(count_q) < thr_i.leave[l])));
    end
  end

  // Hold the hysteresis state (edge 2)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hyst_q <= '0;
    end else begin
      hyst_q <= active;
    end
  end

  // Request the highest active level
  always_comb begin
    level_o = '0;
    for (int unsigned l = 0; l < NL; l++) begin
      if (active[l]) begin
        level_o = level_t'(l + 1);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (NT < (1 << CountW))
    else $error("kpc_droop_fe: %0d taps overflow the ones count", NT);
  end

  property p_disabled_idle;
    @(posedge clk_i) disable iff (!rst_ni) !en_i |-> (level_o == '0);
  endproperty

  property p_level_active;
    @(posedge clk_i) disable iff (!rst_ni) (level_o != '0) |-> active[level_o-1];
  endproperty

  a_disabled_idle :
  assert property (p_disabled_idle)
  else $error("kpc_droop_fe: level requested while disabled");

  a_level_active :
  assert property (p_level_active)
  else $error("kpc_droop_fe: requested level %0d not active", level_o);
`endif

endmodule
